# Bizerte-ERC

Bizerte-ERC is an embedding row cache controller for recommendation-model
training and inference. It sits between an accelerator's pooling engines and
the HBM that holds their embedding tables, and is written in SystemVerilog
for one 480 MHz clock in ASAP7. It ships as a training top
(`bzt_train_top`) and a read-only inference top (`bzt_infer_top`). The
repository also holds an embedding pooling engine and a row-wise Adagrad
engine, each usable alone.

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

| Document | File |
|---|---|
| Interface specification | doc/interface.rst |
| Microarchitecture | doc/architecture.rst |
| Design review | doc/design_review.rst |
| Protocol models | doc/models.rst |
| Verification | doc/verification.rst |
| Gradient accumulation | doc/gradacc.rst |
| Pooling engine interface specification | doc/pool_interface.rst |
| Pooling engine microarchitecture | doc/pool_architecture.rst |
| Adagrad engine interface specification | doc/ada_interface.rst |
| Adagrad engine microarchitecture | doc/ada_architecture.rst |
| Synthesis | syn/README.rst |
| Register headers | sw/bzt_regs.h, sw/bzt_pool_regs.h, sw/bzt_ada_regs.h |

## Building and testing

CI runs these targets, with Python steps under `$(PYTHON)` in a virtual
environment with NumPy and ml-dtypes (Verification, section Continuous
integration):

    make lint test elab cases mutants formal coverage

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang over each build, waivers in `rtl/lint.vlt` |
| `make test` | the tests of `dv/tests.txt`, each top-level test from a random register state, with a count of passed and failed runs. The tests of `dv/known_failures.txt` fail for the reasons given there and do not fail the count |
| `make elab` | refuses latches, combinational loops, undriven and multiply driven nets |
| `make cases` | regenerates `dv/tests/cases` and compares it with the committed files |
| `make mutants` | each deliberate fault of `dv/mutants.tsv`, on a copy of the tree, against its unit's test |
| `make formal` | the proofs of `formal/`, failing on any job not decided |
| `make coverage` | the runs of `dv/coverage_runs.txt` with coverage, failing below 90% or on a bin not hit |
| `make verilate` | the tests under Verilator (outside CI) |
| `make synth` | times a top or a unit at full size (outside CI) |
| `make pnr` | layout, equivalence and gate-level tests of the five tops (outside CI, Synthesis, section Layout) |
| `make model` | the protocol models with Rumur (outside CI) |

The tools behind each step and their versions are listed in `tools/`.

## Releases

Release 1.0 is commit 838113a and holds the cache alone. Release 1.1 is
commit 93fea92. It adds the pooling engine, the pieces that both blocks
share (the queued single-port bank and the FP32 and BF16 lanes), and an
inference top of the cache whose RTL leaves out the write side.

Release 1.2 is commit 0327a57. It adds the Adagrad engine. It also gives the three register files
one APB front end (`bzt_apb_port`), and both engines log a credit that the
row server returns but never received as `CREDIT_SURPLUS`. `make pnr` passed
for all five tops, laid out from the RTL of the release: the cache's tops
from commit 8152903, the Adagrad top from commit 72abde0 and the pooling
engine's tops from commit 3033fd5. `make synth` met the clock at full size
for all five. Every feature of the requirements is in the cache
and tested at the top level, and no data corruption or hang is known in any
of the three blocks.

Commit fb655fc mends two defects of release 1.2. In the training top, once
a copy of a row from the write-back buffer had retired without placing the
row, a later request to the row waited for the row's write and read HBM
again. In the pooling engine, the reorder ring's record fetch could delay a
take, so one-entry bags came slower than one every four cycles at some
row-server latencies. Neither defect corrupts data. `make pnr` passed again for the four tops whose RTL
the mends change, the cache's from commit fb655fc and the pooling engine's
from commit 544154d, and `make synth` met the clock at full size for all
four.

## Results

The top-level testbench checks every response, and the memory image after
a flush, against a reference model. A figure measured on an older commit
than the present RTL names it.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Unloaded hit latency, request to first response beat | at most 12 cycles | 11 cycles | `make test` (perf_hit) |
| All-hit response port use, 20,000 lookups | at least 95% | 100% | `make test` (perf_hit) |
| All-miss read bandwidth, 150-cycle memory, all eight tenants missing with every register at its reset value (for one tenant alone see the interface specification, section Tenant registers): lookups, updates with dirty victims, half of each | at least 90% | 99.4%, 92.5%, 99.3% | `make test` (perf_miss, perf_update_miss, perf_mixed_miss) |
| Read shares at weights 4:2:1:1, four tenants missing, then the weights rewritten to 1:1:4:2 under traffic | within 5% | 0.500, 0.250, 0.125, 0.125, then 0.125, 0.125, 0.500, 0.250 | `make test` (perf_shares, iso_reprogram) |
| The same at the memory port alone, two tenants with writes waiting | within 5% | 0.500, 0.250, 0.125, 0.125 | `make test` (axim) |
| AR picks of other tenants while a tenant waits, writes waiting | at most the AR term (7, 9, 10, 10) | 3, 3, 7, 7 | `make test` (axim) |
| Zipf tenant's hit rate when a scanning tenant with a disjoint mask starts | moves by at most 1 point | +0.13 point (0.5662 to 0.5675) | `make test` (perf_isolation) |
| Quiet tenant's largest miss latency against a flood at its MSHR cap, at the pool, without credits | alone (20) plus the isolation bound (139, 171, 139) | 27, 23, 27 cycles | `make test` (iso_quota) |
| The same against a memory that pauses, sets aside or defers R bursts | alone (20, or 22 deferred) plus the bound (139, 171, 139, or 141, 173, 141 deferred; 67, 83, 67 at the layout size) | paused 26, 29, 26; set aside 26, 25, 24; deferred 23, 24, 23; at most 25 at the layout size | `make test` (axi_r_iso_quota_*) |
| Requests to a row whose write waits in the write-back buffer with W held, after an earlier copy of the row retired unplaced | answered from the buffer, with no AR of the row, in acceptance order | longest wait 51 to 59 cycles (test bound 120), no AR, no response out of order in 92 to 99 reached trials a seed | `make test` (top_review_wbfwd_retired, top_review_wbfwd_order) |
| Hot rows' hit rate with a one-touch scan in their ways | every hot lookup hits | 1.0000 | `make test` (iso_admission) |
| Replay of eight waiters per miss, half updates | none set | 8.40 cycles between a row's responses, 0.246 responses a cycle (limit 0.25) | `make test` (perf_merge_miss) |
| W use, 16 queued write-backs | none set | 100% | `make test` (perf_writeback) |
| Sent write-back entry probed in every slot, last W beat to its release | none set (test limit 12 cycles) | 2 to 5 cycles | `make test` (wbuf, wbuf_full) |
| HITS, MISSES, ADMITS, REJECTS, WB_BYTES and DECERRS over a directed sequence | exact | exact, full and layout size | `make test` (iso_hit_miss*) |
| Every feature under random traffic, errors, maintenance and reset, 50,000 requests a seed | every response and image correct | pass, full size seeds 1 to 4, layout size, inference top, caps above the pool | `make test` (top_stress*) |
| The same against a memory that pauses, sets aside or defers R bursts | every response and image correct | pass, full and layout size seeds 1 and 2, inference seed 1 | `make test` (axi_r_stress_*) |
| Setup slack of the full-size tops, slow corner, synthesis estimate | 0 ps or more at 480 MHz | training +48.0 ps, 576,323 cells, 243 macros; inference +24.1 ps, 348,544 cells, 227 macros (commit fb655fc) | `make synth`, and `make synth SYNTH_TOP=bzt_infer_top SYNTH_FILES=rtl/bzt_infer.f` |
| Layouts at the layout size, WC and BC corners | no negative slack, every net routed, no DRC violation | training setup +80.6 and +893.9 ps, hold +49.1 and +16.9 ps; inference setup +191.4 and +1,035.9 ps, hold +49.9 and +17.7 ps; no violation or unrouted net (commit fb655fc) | `make pnr-layout-train pnr-check-train` and the same for `infer` |
| Routed netlists equal to their RTL | proved | training 480 s, inference 363 s (commit fb655fc) | `make pnr-equiv-train pnr-equiv-infer` |
| Gate-level tests of the layout-size netlists from an unknown state | pass, every control output known out of reset | the reset test and tb_rows or tb_infer_lookup pass (commit fb655fc) | `make pnr-gate-train pnr-gate-infer` |
| Tag, MSHR and write-back rules at two tenants, four sets, four ways, four MSHRs | proved | all 8 tag rules, all 7 write-back rules and 6 of 10 MSHR rules by k-induction; 3 more (`MshrNoReadBeforeWriteDone`, `TakenErrorCurrent`, `NoErrorAfterTaken`) by k-induction for lookup traffic (depth 8) and bounded to depth 24 with updates, and `MshrAnswersInKeyOrder` bounded to depth 24; every cover reached | `make formal` (tagpipe:prove, mshr:prove, mshr:lookup, mshr:lookupcover, wbuf:prove, mshr:check) |
| Retirement of an MSHR and a write-back entry, memory latency 6 | within the bound (97 and 68 cycles at this size) | at most 48 cycles (depth 58) and 40 (depth 47) | `make formal` (mshr:bound, wbuf:bound, mshr:reach, wbuf:reach) |
| Deliberate one-line faults of the cache caught by their unit's test | 30 | 29 caught, 1 proved equivalent (M01 to M10, M12 to M30, M41) | `make mutants` |
| Line and branch coverage of `rtl/`, and the test plan's cover bins | at least 90% each, every bin hit | 99.4% of lines (1,061 of 1,067), 98.9% of branches (2,101 of 2,124), all 213 bins, 11 waived points, from 13 runs (commit 5f1a907); the cache alone 99.9% and 98.7% (commit a9d7ea1) | `make coverage` |
| Protocol models | no error | both pass | `make model` |
| `.ci/run` from a clean clone, empty home folder | at most 75 minutes on 2 cores, about 30 on 8 | 86 minutes on 2 otherwise idle cores (`taskset -c 0,1`), every check passed (commit 3033fd5); 26 minutes on 8 otherwise idle cores, every check passed (commit 4291b55) | `.ci/run` |

## Known issues

| Item | Reason |
|---|---|
| In CI the 13 coverage runs run under Verilator only | `make test` leaves them to `make coverage` (`TEST_ARGS=--leave-coverage-runs`) |
| Coverage in CI misses 29 points | the other tests run only in the simulator, which counts no coverage (Verification, section Coverage runs) |
| Eleven points are waived, four of them hit | `dv/coverage_waivers.txt` gives each with its reason |
| With update traffic, three MSHR rules are proved only to depth 24 (`mshr:check` stays in CI), and the retirement bounds to depths 58 and 47 | no invariants yet tie each update beat in gradacc to its waiter and row, and deeper bounds do not decide in the time budget (Verification, section Formal checks) |
| `MshrAnswersInKeyOrder` (no MSHR answers while an older MSHR of its key has waiters) is proved only to depth 24 (`mshr:check`) | k-induction at depth 8 failed on its invariant `MshrNewerOfKeyHeld` without an invariant of the chain of holds, which is not written |
| The write-back retirement bound leaves out errors and the poison store | with them the last step was undecided after 18 minutes |
| The inference RTL holds 345 register bits that it leaves constant | they are fields of whole-struct registers, which synthesis removes (Microarchitecture, section Sizes and variants) |
| `.ci/run` takes 86 minutes on two cores, over its 75-minute target | `make test` took 44 minutes, `make coverage` 21 and `make formal` 17, of which `mshr:check` holds one core for about 10 minutes. Two attempts cut it from 92 minutes (Verification, section Continuous integration). No seed, test or check was moved out of CI |
| Gate-level tests run on synthesized netlists only, without delays | the routed netlists are proved equal to the RTL instead |
| Layout ports are timed against an ideal clock | a clock that follows the tree failed fast-corner hold by 273 ps in a trial (Synthesis, section Limits) |
| Data errors are injected through the flop model of the data RAMs only | the backdoor reaches no RAM macro and no tag, fill-buffer or write-back RAM |
| The fill buffer's write-pool room rests on an assertion | the pool-overflow assertion checks the two entries kept for R and forwarded beats |
| Counter wrap is not tested | the soonest wrap (`WB_BYTES`) needs 2^24 write-backs, about four hours of simulation |
| Read shares at the layout size follow the weights only with the default memory | with paused or deferred bursts the 16 MSHRs limit the reads (weight 4 gets 0.45 to 0.46) |
| Update-miss read bandwidth at the layout size is 35% | no target is set for the layout size, which has 16 MSHRs |
| W use in a flush of every row is 80% | the walk's copy-in takes the beat banks ahead of W reads |

## Pooling engine

The pooling engine turns bags of weighted row indices into pooled rows
(forward) and, in training, each bag's output gradient into scaled row
updates (backward). Its row port speaks the cache's host protocol for one
tenant. It ships as `bzt_pool_train_top` and the forward-only
`bzt_pool_infer_top`, both with a registered boundary, and holds up to 128
row requests in its reorder ring.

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
model, and with the cache's tops in system tests against NumPy and
ml-dtypes. Each top is laid out whole at 32 slots and four tenants (321,234
and 186,212 synthesized cells), because its lanes keep their width at any
size (Synthesis, section Layout).

| Result | Target | Measured | Make target |
|---|---|---|---|
| Forward response-port use, bags of 1 to 64 entries in both formats, 20,000 rows, 20-cycle and 400-cycle row server | at least 95% | 100%, 100% | `make test` (pool_perf_fwd, pool_perf_fwd_slow) |
| Backward payload-port use, 20,000 updates | at least 95% | 100% | `make test` (pool_perf_bwd) |
| Output latency, last response beat to first output beat | at most 16 cycles | 12 cycles | `make test` (pool_latency) |
| One-entry bags, 2,000 forward and 2,000 backward, also at row-server latencies of 1 to 58 cycles in steps of three and drawn from 1 to 60 | one bag every four cycles | 4.0 cycles a bag, both, at every latency | `make test` (pool_perf_bags, pool_perf_bags_latency, pool_perf_bags_latency_infer) |
| Engine into the cache, Zipf bags with flushes under traffic | pooled rows and memory image as NumPy and ml-dtypes | pass on both tops, layout and full-size cache, 32 and 128 slots | `make test` (pool_sys_*) |
| Setup slack of the full-size tops, slow corner, synthesis estimate | 0 ps or more at 480 MHz | +22.2 ps, 314,806 cells (training); +25.2 ps, 179,276 cells (inference); 10 macros each (commit 544154d) | `make synth SYNTH_TOP=bzt_pool_train_top SYNTH_FILES=rtl/bzt_pool_train.f`, and the same for `bzt_pool_infer_top` |
| Top layouts at the layout size, WC and BC corners | no negative slack, every net routed, no DRC violation | training setup +244.5 and +1,052.9 ps, hold +56.5 and +12.6 ps; inference setup +230.3 and +1,039.5 ps, hold +51.6 and +15.3 ps; no violation or unrouted net (commit 544154d) | `make pnr-layout-pool_train pnr-check-pool_train pnr-layout-pool_infer pnr-check-pool_infer` |
| Routed netlists equal to their RTL | proved | training 271 s, inference 164 s (commit 544154d) | `make pnr-equiv-pool_train pnr-equiv-pool_infer` |
| Gate-level test of the synthesized layout-size netlists from an unknown state | passes, every control output known out of reset | the reset test and tb_pool_rows pass on both tops (commit 544154d) | `make pnr-gate-pool_train pnr-gate-pool_infer` |
| Deliberate one-line faults of the engine caught by their unit's test | every one | 10 of 10 (M32 to M40, M42) | `make mutants` |
| Reorder ring and gradient buffer rules at four slots and four rows | proved | all 16 ring rules and all 9 buffer rules by k-induction, every cover reached | `make formal` (pool_rob:prove, pool_grad:prove, pool_rob:cover, pool_grad:cover) |

| Item | Reason |
|---|---|
| Synthesis merges mac's 32 copies of the weight register into one | the merged register starts the worst path at full size, and it was not split because both estimates meet the clock by 22.2 ps or more and the layouts met setup by 230.3 ps or more |
| A gradient row sent only after all the entries of its bag is not run | the Pooling engine interface specification forbids it (Design review, row P1) |

## Adagrad engine

The Adagrad engine keeps row-wise Adagrad state for the tables that software
assigns to it, alone or behind the pooling engine. It presents the cache's
host ports for one tenant upstream and is a host of the cache, or of any
row server that keeps the protocol, downstream. It holds one FP32 state word
with SECDED per row, 262,144 words at full size. For each update of such a
row it adds the mean square of the gradient to the word m, computes
k = lr / (sqrt(m) + eps) with correctly rounded square root and divide, and
forwards the update with the payload -k x g. Other lookups and updates pass
through unchanged, in acceptance order. The top, `bzt_ada_top`, registers
every port but `host_req_ready_o`, which follows `rst_ni` so that a request
in the first cycle after reset is taken, as in the cache.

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

The Adagrad engine interface specification gives the ports, the registers
and the header `sw/bzt_ada_regs.h`. The top-level tests are written from it
alone and start from a random register state (Verification, section Adagrad
engine). The top is laid out whole at four tenants and 1,024 state words,
because its lanes keep their width at any size.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Lint and elaboration of `bzt_ada_top` | clean | clean | `make lint elab` |
| Register file against a cycle model of the register map and header, full and layout size | every output as specified | pass, about 990,000 outputs compared a seed | `make test` (ada_csr, ada_csr_layout) |
| Smoke test with a row-server stand-in, every kind of update and state command under traffic | every row request, payload, response and counter as the reference model | pass, layout and full size | `make test` (ada_smoke, ada_smoke_full) |
| Directed, random, fence and reset tests | as the reference model, also registers and state words | pass, 14 runs at full and layout size | `make test` (ada_rows, ada_stress, ada_fence, ada_reset and their layout entries) |
| Row payload cycles that carry a beat, 20,000 mixed FP32 and BF16 stepped updates, Zipf rows and then one row | at least 95% | 100%, 100% | `make test` (ada_perf_update, ada_perf_hot) |
| Lookup with nothing ahead, host request port to row request port | at most 6 cycles | 5 cycles | `make test` (ada_latency_lookup) |
| Update with nothing ahead and every credit held, last payload beat to the row request port | at most 128 cycles | 84 cycles | `make test` (ada_latency_update) |
| Update, payload credit pulse to the row request port, and to its last payload beat (H) | at most 152 and 150 cycles | 78 and 83 cycles | `make test` (ada_perf_update, ada_perf_hot) |
| Pooling engine, Adagrad engine and cache in a chain with the AXI memory model, state commands, flushes and failing reads | every pooled row, payload, status, state word and the memory image as NumPy row-wise Adagrad | pass, layout size seeds 1 and 2, full size seed 1 | `make test` (ada_sys, ada_sys_full) |
| State step at four state words, and the response credits | proved | by k-induction without a bound: each stepped update reads its word's last earlier write and poison bit at every spacing of four cycles or more but seven, and each indirect `READ` returns a value the word held, with up to two flipped bits (depth 4). Each credit count is as specified, and each own response and grant downstream spends one credit of its tenant (depth 2). The count reaches 255 (cover at step 258) | `make formal` (ada_state:prove, ada_state:faults, ada_credit:prove, ada_credit:saturate, ada_state:cover, ada_credit:cover) |
| First-cycle request after every reset (review row A6), credits across `TENANT` writes (A7), credits returned that were never spent | served as the model, credits kept per tenant, `CREDIT_SURPLUS` logged | pass at full and layout size | `make test` (ada_reset, ada_rsp_credits, ada_credit_surplus and their layout entries) |
| Stray responses, also one ending in the cycle a request is forwarded | dropped and logged as `RSP_STRAY`, and a response settling the request of its cycle takes its stepped flag | pass, directed and in the unit test's random traffic | `make test` (ada_rsp_stray, ada_issue, ada_rows) |
| Setup slack of the full-size top, slow corner, synthesis estimate | 0 ps or more at 480 MHz | +10.3 ps, 256,132 cells, 136 macros (commit 72abde0) | `make synth SYNTH_TOP=bzt_ada_top SYNTH_FILES=rtl/bzt_ada.f` |
| Top layout at the layout size, WC and BC corners | no negative slack, routed, no DRC violation | setup +213.7 and +798.8 ps, hold +40.4 and +13.8 ps, no violation or unrouted net, 305,187 cells and 9 macros (commit 72abde0) | `make pnr-layout-ada pnr-check-ada` |
| Routed netlist equal to its RTL | proved | 671 s, 3,313 points (commit 72abde0) | `make pnr-equiv-ada` |
| Gate-level tests of the synthesized layout-size netlist, from an unknown state | pass, every control output known out of reset | the reset test, `tb_ada_reset` and `tb_ada_rows` pass, without state-store faults (netlist of commit 72abde0, tests of commit 4c66786) | `make pnr-gate-ada` |
| Deliberate one-line faults of the engine caught by their unit's test | every one | 12 of 12 (M43 to M54) | `make mutants` |
| Line and branch coverage of each engine file, and the engine's cover bins | at least 90% each, every bin hit | every file at least 90.2% of lines and 95.7% of branches, 225 of 230 lines and 489 of 494 branches in all, all 52 bins, from `ada_rows` and `ada_reset` (RTL of commit 72abde0) | `make coverage` |

| Item | Reason |
|---|---|
| The state proofs run at four words with at most two flipped bits, and their `check` tasks are not run | SECDED handles no more than two bits, and `prove` decides the `check` rules without a bound |
| The rate unit's latency (`RateLatency`) is asserted only in scale | the rate unit reads no package, but its unit test checks every result's latency |
| Coverage in CI counts the engine at full size only, and `bzt_ada_rate` has the least margin (90.2% of lines) | the two runs chosen from 24 on commit 208fd0e are full-size, and the other engine tests run only in the simulator |
| Two engine cover bins are counted at the ports | their counts include the payload queue and the request slice (Verification, section Cover points) |
| `CREDIT_SURPLUS` has no error-log bin, and `SurplusWithSend` (a surplus with a send) is not reached | the code came after the cover group, and the unit test returns surplus credits only while idle. `ada_credit_surplus` and `ada_issue` check it |
| The reference model takes a response as a stray if it starts before its request's handshake | the specification owes a request from its first presented cycle. The top tests send strays only while idle, and `ada_issue` and `ada_rsp_stray` check the race |
| No test makes a refused `TENANT` write meet a `CREDIT_SURPLUS` event | the csr unit test has no such case |
