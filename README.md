# Bizerte-ERC

Bizerte-ERC is an embedding row cache controller for recommendation-model
training and inference. It sits between the pooling engines of an
accelerator and the HBM that holds their embedding tables, and is written in
SystemVerilog for one 480 MHz clock in ASAP7. It ships as a training top
(`bzt_train_top`) and a read-only inference top (`bzt_infer_top`). The
repository also holds an embedding pooling engine and a row-wise Adagrad
engine, each usable alone (sections Pooling engine and Adagrad engine).

```
 request --> ingress --> keyhash --> tagpipe ---------------> dataarr --> egress --> response
 payload --> (queues,    (descriptor, (tags, RRIP,            (4 banks,     ^
              payload     address,     MSHR and write-back     SECDED)      |
              buffer)     H3)          match)                   ^  |        |
                             sketch <----+      |               |  v        |
                           (admission)  -->  mshr <-- R --- axim  gradacc   |
                                              |  fill buffers (DRR)  |      |
                                              +----------------------+------+
                                              v                     ^
                                             wbuf ----- AW/W/B -----+
 APB --> csr (descriptors, tenant configuration, counters, error log)   maint --> tagpipe
```

## Features

- 1 MiB of 256-byte rows (64 FP32 or 128 BF16 elements) in 256 sets of 16
  ways, for eight tenants and up to 64 tables set through APB4 registers.
- Count-min-sketch admission in the TinyLFU style, with a region per tenant
  and background aging, against an RRIP victim.
- 64 outstanding misses on a 512-bit AXI4 port, with merged secondary
  requests, reads forwarded from the write-back buffer, and fills and
  write-backs shared by deficit round robin on per-tenant weights.
- Per-tenant isolation: way masks, MSHR minimums and caps, request queues
  with credits, response-row reservation and counters.
- In-place FP32 and BF16 gradient accumulation with round to nearest-even,
  and write-back of dirty rows (training top only).
- SECDED per 64 bits, poisoned responses on uncorrectable data and fill
  errors, and flush and invalidate by table, tenant or all.

## Documents

| Document | File | Contents |
|---|---|---|
| Interface specification | doc/interface.rst | ports, protocols, registers, ordering and reset, as a verifier needs them |
| Microarchitecture | doc/architecture.rst | units, slot pipeline, unit interfaces |
| Design review | doc/design_review.rst | faults found in the plans and where each is covered |
| Protocol models | doc/models.rst | models of the row states and the slot pipeline |
| Verification | doc/verification.rst | test plan, what each test checks, measured figures |
| Gradient accumulation | doc/gradacc.rst | accumulation arithmetic |
| Pooling engine interface specification | doc/pool_interface.rst | ports, registers, arithmetic, ordering and reset of the pooling engine |
| Pooling engine microarchitecture | doc/pool_architecture.rst | units, slot ring and unit interfaces of the pooling engine |
| Adagrad engine interface specification | doc/ada_interface.rst | ports, registers, arithmetic, state store, ordering and reset of the Adagrad engine |
| Adagrad engine microarchitecture | doc/ada_architecture.rst | units, pipeline, state step and unit interfaces of the Adagrad engine |
| Synthesis | syn/README.rst | constraints, how to run synthesis and layout, results |
| Register headers | sw/bzt_regs.h, sw/bzt_pool_regs.h, sw/bzt_ada_regs.h | register maps for software |

## Building and testing

CI runs

    make lint test elab cases mutants formal coverage

`make lint` runs Verilator `-Wall` and slang over each shipped build, with
every waiver and its reason in `rtl/lint.vlt`. `make test` runs the tests of
`dv/tests.txt`, each top-level test from a random register state, and ends
with a count of passed and failed runs. The tests of `dv/known_failures.txt`
fail on the design as it stands, for the reasons given there, and run
without failing the count. `make elab` refuses latches, combinational loops,
undriven and multiply driven nets. `make cases` regenerates the case files
of `dv/tests/cases` with NumPy and ml-dtypes and compares them with the
committed ones. `make mutants` runs each deliberate fault of
`dv/mutants.tsv` on a copy of the tree against its unit's test. `make formal`
runs the proofs of `formal/` and fails on any job not decided. `make
coverage` runs `dv/coverage_runs.txt` with line, branch and covergroup
coverage, and fails below 90% or on a cover bin not hit (Verification,
sections Coverage and Continuous integration). CI runs every Python step
under `$(PYTHON)`, in a virtual environment with NumPy and ml-dtypes.

Outside CI, `make verilate` runs the tests under Verilator, `make synth`
times a top or a unit at full size, `make pnr` takes the five tops through
layout, equivalence and gate-level tests at their layout sizes (Synthesis),
and `make model` runs the protocol models with Rumur. The tools behind each
step and their versions are listed in `tools/README.rst`.

## Releases

Release 1.0 is commit 838113a and holds the cache alone. Release 1.1 is
commit 93fea92. It adds the pooling engine, the pieces that both blocks
share (the queued single-port bank and the FP32 and BF16 lanes), and an
inference top of the cache whose RTL leaves out the write side.

Release 1.2 adds the Adagrad engine (section Adagrad engine), with the
header `sw/bzt_ada_regs.h` and its interface specification. It also gives
the three register files one APB front end (`bzt_apb_port`), and both
engines log a credit that the row server returns but never received as
`CREDIT_SURPLUS`. `make pnr` passed for all five tops: the cache's and the
pooling engine's tops laid out from commit 8152903, the Adagrad top from
commit 72abde0, whose RTL is that of the release. `make synth` met the clock
at full size for all five. Every feature of the requirements is in the cache
and tested at the top level, and no data corruption or hang is known in any
of the three blocks.

## Results

The top-level testbench checks every response, and the memory image after
a flush, against a reference model. A figure measured on a commit older than
the present RTL names it.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Unloaded hit latency, request to first response beat | at most 12 cycles | 11 cycles | `make test` (perf_hit) |
| All-hit response port use, 20,000 lookups | at least 95% | 100% | `make test` (perf_hit) |
| All-miss read bandwidth, 150-cycle memory: lookups, updates with dirty victims, half of each | at least 90% | 99.4%, 92.5%, 99.3% | `make test` (perf_miss, perf_update_miss, perf_mixed_miss) |
| Read shares at weights 4:2:1:1, four tenants missing, then the weights rewritten to 1:1:4:2 under traffic | within 5% | 0.500, 0.250, 0.125, 0.125, then 0.125, 0.125, 0.500, 0.250 | `make test` (perf_shares, iso_reprogram) |
| The same at the memory port alone, two tenants with writes waiting | within 5% | 0.500, 0.250, 0.125, 0.125 | `make test` (axim) |
| AR picks of other tenants while a tenant waits, writes waiting | at most the AR term (7, 9, 10, 10) | 3, 3, 7, 7 | `make test` (axim) |
| Zipf tenant's hit rate when a scanning tenant with a disjoint mask starts | moves by at most 1 point | +0.13 point (0.5662 to 0.5675) | `make test` (perf_isolation) |
| Quiet tenant's largest miss latency against a flood at its MSHR cap, at the pool, without credits | alone (20) plus the isolation bound (139, 171, 139) | 27, 23, 27 cycles | `make test` (iso_quota) |
| The same against a memory that pauses, sets aside or defers R bursts | alone (20, or 22 deferred) plus the bound (139, 171, 139, or 141, 173, 141 deferred; 67, 83, 67 at the layout size) | paused 26, 29, 26; set aside 26, 25, 24; deferred 23, 24, 23; at most 25 at the layout size | `make test` (axi_r_iso_quota_*) |
| Hot rows' hit rate with a one-touch scan in their ways | every hot lookup hits | 1.0000 | `make test` (iso_admission) |
| Replay of eight waiters per miss, half updates | none set | 8.40 cycles between a row's responses, 0.246 responses a cycle (limit 0.25) | `make test` (perf_merge_miss) |
| W use, 16 queued write-backs | none set | 100% | `make test` (perf_writeback) |
| Sent write-back entry probed in every slot, last W beat to its release | none set (test limit 12 cycles) | 2 to 5 cycles | `make test` (wbuf, wbuf_full) |
| HITS, MISSES, ADMITS, REJECTS, WB_BYTES and DECERRS over a directed sequence | exact | exact, full and layout size | `make test` (iso_hit_miss*) |
| Every feature under random traffic, errors, maintenance and reset, 50,000 requests a seed | every response and image correct | pass, full size seeds 1 to 4, layout size, inference top, caps above the pool | `make test` (top_stress*) |
| The same against a memory that pauses, sets aside or defers R bursts | every response and image correct | pass, full and layout size seeds 1 and 2, inference seed 1 | `make test` (axi_r_stress_*) |
| Setup slack of the full-size training top, slow corner, synthesis estimate | 0 ps or more at 480 MHz | +29.1 ps, 574,494 cells, 243 macros (commit 8152903) | `make synth` |
| The same, inference top | 0 ps or more at 480 MHz | +50.4 ps, 349,600 cells, 227 macros (commit 8152903) | `make synth SYNTH_TOP=bzt_infer_top SYNTH_FILES=rtl/bzt_infer.f` |
| Layouts at the layout size, WC and BC corners | no negative slack, every net routed, no DRC violation | training setup +51.3 and +959.1 ps, hold +33.3 and +16.4 ps; inference setup +130.1 and +1,031.9 ps, hold +50.6 and +19.3 ps; no violation or unrouted net (commit 8152903) | `make pnr-layout-train pnr-check-train` and the same for `infer` |
| Routed netlists equal to their RTL | proved | training 802 s, 21,240 points; inference 612 s, 16,349 points (commit 8152903) | `make pnr-equiv-train pnr-equiv-infer` |
| Gate-level tests of the layout-size netlists from an unknown state | pass, every control output known out of reset | the reset test and tb_rows or tb_infer_lookup pass (commit 8152903) | `make pnr-gate-train pnr-gate-infer` |
| Tag, MSHR and write-back rules at two tenants, four sets, four ways, four MSHRs | proved | all 8 tag rules, all 6 write-back rules and 6 of 9 MSHR rules by k-induction; the other 3 (`MshrNoReadBeforeWriteDone`, `TakenErrorCurrent`, `NoErrorAfterTaken`) by k-induction for lookup traffic (depth 8) and bounded to depth 24 with updates; every cover reached | `make formal` (tagpipe:prove, mshr:prove, mshr:lookup, mshr:lookupcover, wbuf:prove, mshr:check) |
| Retirement of an MSHR and a write-back entry, memory latency 6 | within the bound (97 and 68 cycles at this size) | at most 48 cycles (depth 58) and 40 (depth 47) | `make formal` (mshr:bound, wbuf:bound, mshr:reach, wbuf:reach) |
| Deliberate one-line faults of the cache caught by their unit's test | 30 | 29 caught, 1 proved equivalent (M01 to M10, M12 to M30, M41) | `make mutants` |
| Line and branch coverage of `rtl/`, and the test plan's cover bins | at least 90% each, every bin hit | 99.4% of lines (1,053 of 1,059), 99.0% of branches (2,098 of 2,120), all 213 bins, 11 waived points, from 13 runs (commit 208fd0e); the cache alone 99.9% and 98.7% (commit a9d7ea1) | `make coverage` |
| Protocol models | no error | both pass | `make model` |
| `.ci/run` from a clean clone | at most 75 minutes on 2 cores, about 30 on 8 | 92 minutes on 2 cores (commit 01a3de9); 47 for the cache alone (commit a9d7ea1) | `.ci/run` |

## Known issues

| Item | Reason |
|---|---|
| In CI the 13 coverage runs run under Verilator only | `make test` leaves them to `make coverage` (`TEST_ARGS=--leave-coverage-runs`), and without that setting runs every seed in the simulator |
| Coverage in CI misses 28 points | the other tests run only in the simulator, which counts no coverage, and the runs are chosen again (`COVERAGE_ARGS=--candidates`, then `--select`) when the RTL or tests change (Verification, section Coverage) |
| Eleven points are waived, four of them hit | `dv/coverage_waivers.txt` gives each with its reason |
| With update traffic, three MSHR rules are proved only to depth 24 (`mshr:check` stays in CI), and the retirement bounds to depths 58 and 47 | the invariants that tie each update beat in gradacc to the waiter and row that sent it are not written. Two sets of fill-buffer invariants were not inductive, the last left the induction step undecided after 20 minutes, and abc pdr left the three rules undecided after 16 minutes. Deeper bounds do not decide in the time budget |
| The write-back retirement bound leaves out errors and the poison store | with them the last step was undecided after 18 minutes |
| The inference RTL holds 345 register bits that it leaves constant | they are fields of whole-struct registers, which synthesis removes (Microarchitecture, section Sizes and variants) |
| `.ci/run` takes 92 minutes on two cores, over its 75-minute target | `make test` took 48 minutes, `make coverage` 25 and `make formal` 15 (Verification, section Continuous integration). No seed or check was moved out of CI |
| Gate-level tests run on synthesized netlists only, without delays | the routed netlists are proved equal to the RTL instead |
| Layout ports are timed against an ideal clock | a clock that follows the tree failed fast-corner hold by 273 ps in a trial (Synthesis, section Limits) |
| Data errors are injected through the flop model of the data RAMs only | builds with RAM macros, and the tag, fill-buffer and write-back RAMs, are not reached by the backdoor |
| The fill buffer's write-pool room rests on an assertion | the two entries kept for R and forwarded beats are checked by the pool-overflow assertion, not by argument |
| Counter wrap is not tested | the soonest wrap (`WB_BYTES`) needs 2^24 write-backs, about four hours of simulation |
| Read shares at the layout size follow the weights only with the default memory | with paused or deferred bursts the 16 MSHRs limit the reads (weight 4 gets 0.45 to 0.46) |
| Update-miss read bandwidth at the layout size is 35% | no target is set for the layout size, which has 16 MSHRs |
| W use in a flush of every row is 80% | the walk's copy-in takes the beat banks ahead of W reads |

## Pooling engine

The pooling engine turns bags of weighted row indices into pooled rows
(forward) and, in training, turns each bag's output gradient into scaled row
updates (backward). Its row port speaks the cache's host protocol for one
tenant, so it drives the cache or any row server that keeps that protocol.
It ships as `bzt_pool_train_top` and the forward-only `bzt_pool_infer_top`,
both with a registered boundary, and holds up to 128 row requests in flight
in its reorder ring.

```
 index ----> cmd ----------------> issue ------------------> row request, payload
 gradient -> (intake, framing,     (slot ring, credits,
              format check,         payload queue) <-- scale (32 multiply lanes)
              gradient buffer)       | alloc
                                     v
 row response ---------------------> rob (tags, four beat banks, in-order drain)
                                     v
                                    mac (32 multiply and 32 FP32 add lanes)
                                     v
                                    out (BF16 rounding, output queue) --> output
 APB --> csr (registers, counters, error log)
```

The engine is tested alone against a row-server model and a reference
model, and into the cache's tops by system tests that compare every pooled
row and the flushed image with NumPy and ml-dtypes. Each top is laid out
whole at 32 slots and four tenants (321,234 synthesized cells for training,
186,212 for inference), because its lanes keep their width at any size and
both layouts met every check that way.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Forward response-port use, bags of 1 to 64 entries in both formats, 20,000 rows, 20-cycle and 400-cycle row server | at least 95% | 100%, 100% | `make test` (pool_perf_fwd, pool_perf_fwd_slow) |
| Backward payload-port use, 20,000 updates | at least 95% | 100% | `make test` (pool_perf_bwd) |
| Output latency, last response beat to first output beat | at most 16 cycles | 12 cycles | `make test` (pool_latency) |
| One-entry bags, 2,000 forward and 2,000 backward | one bag every four cycles | 4.0 cycles a bag, both | `make test` (pool_perf_bags) |
| Engine into the cache, Zipf bags with flushes under traffic, pooled rows and memory image | bit for bit as NumPy and ml-dtypes | pass on both tops, layout and full-size cache, 32 and 128 slots | `make test` (pool_sys_*) |
| Setup slack of the full-size tops, slow corner, synthesis estimate | 0 ps or more at 480 MHz | +9.1 ps, 315,018 cells (training); +4.4 ps, 178,061 cells (inference); 9 macros each (commit 8152903) | `make synth SYNTH_TOP=bzt_pool_train_top SYNTH_FILES=rtl/bzt_pool_train.f`, and the same for `bzt_pool_infer_top` |
| Top layouts at the layout size, WC and BC corners | no negative setup or hold slack, every net routed, no DRC violation | setup +201.8 and +1,021.6 ps, hold +54.6 and +14.9 ps (training); setup +301.7 and +1,140.3 ps, hold +63.3 and +13.8 ps (inference); 0 router violations and 0 unrouted nets in both (commit 8152903) | `make pnr-layout-pool_train pnr-check-pool_train pnr-layout-pool_infer pnr-check-pool_infer` |
| Routed netlists equal to their RTL | proved | training in 838 s, 3,258 compare points; inference in 1,350 s, 2,739 points (commit 8152903) | `make pnr-equiv-pool_train pnr-equiv-pool_infer` |
| Gate-level test of the synthesized layout-size netlists from an unknown state | passes, every control output known out of reset | both tops: the reset test and tb_pool_rows pass, and the ports match each netlist (commit 8152903) | `make pnr-gate-pool_train pnr-gate-pool_infer` |
| Deliberate one-line faults of the engine caught by their unit's test | every one | 10 of 10 (M32 to M40, M42) | `make mutants` |
| Reorder ring and gradient buffer rules at four slots and four rows | proved | by k-induction all 16 ring rules and all 9 buffer rules (Verification, section Pooling engine rules); every cover reached | `make formal` (pool_rob:prove, pool_grad:prove, pool_rob:cover, pool_grad:cover) |

| Item | Reason |
|---|---|
| Synthesis merges mac's 32 copies of the weight register into one | the merged register starts the worst path at full size, but the layouts met setup with it, so it was not split |
| A gradient row sent only after all the entries of its bag is not run | the Pooling engine interface specification forbids it (Design review, row P1) |

## Adagrad engine

The repository also holds an optimizer-state engine for row-wise Adagrad,
usable alone or behind the pooling engine. It sits in the cache's host
protocol for one tenant: upstream it presents the cache's host ports, and
downstream it is a host of the cache or of any row server that keeps the
protocol. It holds one FP32 state word with SECDED for every row of the
tables that software assigns to it, 262,144 words at full size. For each
update of such a row it adds the mean square of the gradient to the word,
computes k = lr / (sqrt(m) + eps) with correctly rounded square root and
divide, and forwards the update with the payload -k x g. Lookups and updates
of other tables pass through unchanged, in acceptance order. It ships as one
top, `bzt_ada_top`, with a registered boundary on every port but
`host_req_ready_o`, which follows `rst_ni` so that a request presented in the
first cycle after reset is taken, as the cache takes it.

```
 request, payload --> intake (intake queue, tenant checks, gradient buffer, admission) ---+
                        |  row beats       | admitted updates          ^ second read      |
                        v                  v                           |                  |
                      norm --G--> state --m--> rate --k--> scale (scalar queue, -k x g)   |
                      (squares,   (state RAM,  (sqrt, +eps,   | beats, own entries        |
                       tree)       SECDED)      divide)       v                  flight   |
                                                            issue <-----------------------+
                                                      (flight queue, payload queue, credits)
                                                              |      | own responses
                           row request, payload, credits <----+      v
 row response -----------------------------------------------------> rsp --> host response
 APB --> csr (settings, table regions, state commands, counters, error log)
```

Every unit is in RTL with its own test, and the core connects them. The
registers, the header `sw/bzt_ada_regs.h` and the ports are specified in the
Adagrad engine interface specification. The engine's lint, elaboration,
unit, top-level and system tests, deliberate faults, coverage runs and
formal proofs are part of the checks above. Its top-level
tests, written from the specification alone, drive the top with a host model,
the pooling tests' row-server model and the APB model from a random register
state, check every row request, payload beat and response against the
engine's reference model, and measure the targets (Verification, section
Adagrad engine). A smoke test of the top (`ada_smoke`) also checks the wiring.
`make pnr` takes the top through layout, equivalence and gate-level tests at
the layout size of four tenants and 1,024 state words. It is laid out whole,
at 248,153 synthesized cells, because its lanes keep their width at any size
and the layout met every check that way (Synthesis, section Layout
results).

| Result | Target | Measured | Make target |
|---|---|---|---|
| Lint and elaboration of `bzt_ada_top` | clean | clean | `make lint elab` |
| Register file against a cycle model of the register map and the header, full and layout size | every output as specified | pass, about 990,000 outputs compared a seed | `make test` (ada_csr, ada_csr_layout) |
| Top with a row-server stand-in: initialised state, lookups, stepped and raw updates in both formats, updates beyond a region, INIT, WRITE and READ under traffic | every row request, payload, response and counter as the reference model | pass, 380 to 390 row requests and 401 responses a seed, layout and full size | `make test` (ada_smoke, ada_smoke_full) |
| Directed, random, fence and reset tests against the reference model, from a random register state | every row request, payload, response, register and state word as the model | pass, 14 runs at full and layout size, 114 CPU seconds in all | `make test` (ada_rows, ada_stress, ada_fence, ada_reset and their layout entries) |
| Row payload cycles that carry a beat, 20,000 stepped updates of a fixed-seed Zipf row list, FP32 and BF16 mixed | at least 95% | 100% | `make test` (ada_perf_update) |
| The same with every update of one row | at least 95% | 100% | `make test` (ada_perf_hot) |
| Lookup with nothing ahead, host request port to row request port | at most 6 cycles | 5 cycles | `make test` (ada_latency_lookup) |
| Update with nothing ahead and every credit held, last payload beat to the row request port | at most 128 cycles | 84 cycles | `make test` (ada_latency_update) |
| Update, payload credit pulse to the row request port, and to its last payload beat (H) | at most 152 and 150 cycles | 78 and 83 cycles | `make test` (ada_perf_update, ada_perf_hot) |
| Pooling engine, Adagrad engine and cache in a chain with the AXI memory model, Zipf bags, state commands, flushes and failing memory reads | every pooled row, payload, response status, state word and the memory image bit for bit as NumPy row-wise Adagrad in acceptance order | pass, layout size seeds 1 and 2, full size seed 1 | `make test` (ada_sys, ada_sys_full) |
| State step at four state words, and the response credits | proved | unbounded by k-induction: every stepped update picks the value and poison bit written by the last earlier update of its word or by the last `INIT` or `WRITE` of it, at every spacing of four cycles or more but seven, and every indirect `READ` returns a value its word held, without and with faults of up to two bits arising in a written word (depth 4); each tenant's response credit count as specified, every own response spends exactly one credit and none is sent without one, every grant downstream pays for a request of its tenant (depth 2); the count reaches 255 (cover at step 258); every cover reached | `make formal` (ada_state:prove, ada_state:faults, ada_credit:prove, ada_credit:saturate, ada_state:cover, ada_credit:cover) |
| First-cycle request after every reset (review row A6), response credits per tenant across `TENANT` writes (A7), credits returned that were never spent | served and checked against the model; credits kept per tenant; `CREDIT_SURPLUS` logged with the counts held | pass at full and layout size | `make test` (ada_reset, ada_rsp_credits, ada_credit_surplus and their layout entries) |
| Stray responses, also one ending in the cycle a request is forwarded | dropped and logged as `RSP_STRAY`; a response settling the request forwarded in its cycle takes that request's stepped flag | pass, directed and in the random traffic of the unit test on every seed | `make test` (ada_rsp_stray, ada_issue, ada_rows) |
| Setup slack of the full-size top, slow corner, synthesis estimate | 0 ps or more at 480 MHz | +10.3 ps, 256,132 cells, 136 macros (commit 72abde0) | `make synth SYNTH_TOP=bzt_ada_top SYNTH_FILES=rtl/bzt_ada.f` |
| Top layout at the layout size, WC and BC corners | no negative setup or hold slack, routed, no DRC violation | setup +213.7 and +798.8 ps, hold +40.4 and +13.8 ps, 0 router violations, 0 unrouted nets, 305,187 standard cells and 9 macros (commit 72abde0) | `make pnr-layout-ada pnr-check-ada` |
| Routed netlist equal to its RTL | proved | proved in 671 s, 3,313 compare points (commit 72abde0) | `make pnr-equiv-ada` |
| Gate-level tests of the synthesized layout-size netlist, from an unknown state | pass, every control output known out of reset | the reset test, `tb_ada_reset` and `tb_ada_rows` pass (state-store faults left out, since the netlist has no store backdoor); the harness's ports match the netlist's widths (netlist of commit 72abde0, tests of commit 4c66786) | `make pnr-gate-ada` |
| Deliberate one-line faults of the engine caught by their unit's test | every one | 12 of 12 (M43 to M54) | `make mutants` |
| Line and branch coverage of each engine file, and the engine's cover bins | at least 90% each, every bin hit | every file at least 90.2% of lines and 95.7% of branches, 225 of 230 lines and 489 of 494 branches of the engine's units, all 52 bins, from `ada_rows` and `ada_reset` (RTL of commit 72abde0) | `make coverage` |

| Item | Reason |
|---|---|
| The state proofs run at four state words, with at most two bits flipped in a word between its writes, and the `check` tasks of the two proof files are not run | two flipped bits are the errors that SECDED corrects or detects. The `check` tasks are bounded runs of the rules that the `prove` task decides without a bound (Verification, section Adagrad engine rules) |
| Inside the engine, the rate unit's latency (`RateLatency`) is checked only through scale's assertion that rate results arrive in its take phase | the rate unit's file list does not read the package, so the unit holds no check of its own latency. Its unit test checks the latency of every result |
| Coverage in CI counts the engine at full size only | the selection, made from 24 candidates on commit 208fd0e, chose two runs of the full-size harness (`ada_rows`, `ada_reset`), which still hit every engine bin and the file targets on the present RTL. The layout-size harness, the unit tests and the system test run in the simulator only, where no coverage is counted. `bzt_ada_rate` is at 90.2% of lines, the least margin of any file |
| Two engine cover bins are counted at the ports, not inside the engine | the gradient buffer counts the payload rows held and the updates admitted whose payload has not left the row port, and the flight queue counts a request until its handshake, so both can exceed the engine's own count by the payload queue and the request slice (Verification, section Cover points) |
| `CREDIT_SURPLUS` has no bin in the engine's error-log cover group, and a surplus in the same cycle as a send (cover point `SurplusWithSend`) is not reached by the unit test | the code was added after the cover group was chosen, and the unit test returns surplus credits only while nothing is sent. `ada_credit_surplus` and `ada_issue` check the code itself |
| The reference model takes a response as a stray when it starts before the request's first cycle on the row request port has ended in a handshake | the specification counts a request as owed from its first presented cycle, so the two differ only when a stray starts while a request waits at the row port. The top tests send strays only while the engine is idle, and `ada_issue` and `ada_rsp_stray` check that race at the unit |
| No register test makes a refused `TENANT` write meet a `CREDIT_SURPLUS` event in the same cycle | the csr unit test has no such case |
