# Bizerte-ERC

Bizerte-ERC is an embedding row cache controller for recommendation-model
training and inference. It sits between the pooling engines of an accelerator
and HBM and holds 1 MiB of 256-byte rows in 256 sets of 16 ways for eight
tenants. Rows are admitted by a count-min sketch, 64 misses can be outstanding
on a 512-bit AXI4 port, FP32 and BF16 gradients are accumulated in place, and
dirty rows are written back. It is written in SystemVerilog for one 480 MHz
clock in ASAP7 and ships as a training top (`bzt_train_top`) and a read-only
inference top (`bzt_infer_top`).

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

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | ports, protocols, registers, ordering and reset, as a verifier needs them |
| doc/architecture.rst | units, slot pipeline, unit interfaces |
| doc/design_review.rst | faults found in the architecture and where each is covered |
| doc/models.rst | protocol models of the row states and the slot pipeline |
| doc/verification.rst | test plan, what each test checks, and the measured figures |
| doc/gradacc.rst | accumulation arithmetic |
| doc/pool_interface.rst, doc/pool_architecture.rst | specification of the embedding pooling engine, whose RTL is not yet written |
| syn/README.rst | synthesis constraints and results |
| sw/bzt_regs.h | register header for software |

## Building and testing

The checks run by CI are

    make lint test elab cases mutants formal coverage

`make lint` runs Verilator with `-Wall` and slang over each shipped build,
with every waiver and its reason in `rtl/lint.vlt`. `make test` runs the
self-checking tests listed in `dv/tests.txt` and ends with a count of passed
and failed runs. Every top-level test starts the block from a random register
state drawn from its seed. Tests that fail on the design as it stands are
listed with their reasons in `dv/known_failures.txt`; they run every time and
do not fail the count. `make elab` reads the design for synthesis and refuses
latches, combinational loops, undriven and multiply driven nets. `make cases`
regenerates the trace and rounding files of `dv/tests/cases` with NumPy and
ml-dtypes and compares them with the committed ones. `make mutants` applies
each deliberate one-line fault of `dv/mutants.tsv` to a copy of the tree and
runs it against its unit's test. These faults are test bugs made on purpose
and never touch the product. `make formal` runs the SymbiYosys checks of the
tag, MSHR and write-back rules in `formal/` at two tenants, four sets, four
ways and four MSHRs, with the retirement bounds, and fails on any job that
is not decided. `make coverage` builds the tests under Verilator with line,
branch and covergroup coverage, reports each unit's figures and every cover
bin of the test plan, and fails below 90% of lines or branches or on a bin
not hit. In CI it runs each test on its first seed, at full size where a test
also runs at the layout size (Verification, section Coverage).

These targets are outside CI. `make verilate` runs the
tests under Verilator without coverage. `make synth` synthesizes and times a
top or a unit, and `make pnr` takes both tops at the layout size through
layout, equivalence and gate-level tests (Synthesis). `make model` runs
the protocol models with the Rumur model checker. The tools behind each step
and their versions are listed in `tools/README.rst`.

## Status

Every unit is in RTL with its own self-checking test, and both tops run end
to end under the top-level testbench, which checks every response and the
memory image after a flush against a reference model. The stress test runs
every feature at once under random traffic, errors, maintenance, register
changes and a reset in mid-traffic. The figures below were measured by the
make target named. Synthesis and layout figures name the commit they were
measured on where it is older than the present RTL.

No release has been made. Every feature is in and tested at the top level,
and no data corruption or hang is known, but `make pnr` does not pass: the
training layout misses setup at the slow corner, and the inference layout has
not been run on the present RTL (Known issues).

| Result | Target | Measured | Make target |
|---|---|---|---|
| Unloaded hit latency, request to first response beat | at most 12 cycles | 9 cycles | `make test` (perf_hit) |
| All-hit response port use, 20,000 lookups | at least 95% | 100% | `make test` (perf_hit) |
| All-miss read bandwidth, lookups, fixed 150-cycle memory | at least 90% | 99.4% | `make test` (perf_miss) |
| All-miss read bandwidth, updates with dirty victims, 150-cycle memory | at least 90% | 92.5% | `make test` (perf_update_miss) |
| All-miss read bandwidth, half lookups and half updates with dirty victims, 150-cycle memory | at least 90% | 99.4% | `make test` (perf_mixed_miss) |
| Read shares at weights 4:2:1:1, four tenants missing | within 5% | 0.500, 0.250, 0.125, 0.125 | `make test` (perf_shares) |
| Read shares after the weights are rewritten under traffic (4:2:1:1, then 1:1:4:2) | within 5% | 0.500, 0.250, 0.125, 0.125, then 0.125, 0.125, 0.500, 0.250 | `make test` (iso_reprogram) |
| Zipf tenant's hit rate when a scanning tenant with a disjoint mask starts | moves by at most 1 point | +0.10 point (0.5675 to 0.5685) | `make test` (perf_isolation) |
| Quiet tenant's largest miss latency against a tenant flooding at its MSHR cap, at the pool, without credits | alone (16) plus the isolation bound (135, 167, 135 cycles) | 20, 19, 20 cycles | `make test` (iso_quota) |
| The same against a memory that pauses R bursts, sets bursts aside for other IDs or defers whole bursts | alone (16) plus the isolation bound (135, 167, 135 cycles; 63, 79, 63 at the layout size) | pauses 23, 22, 20; set aside 21, 21, 21; deferred 19, 19, 19; at most 22 at the layout size | `make test` (axi_r_iso_quota_*) |
| Hot rows' hit rate with a one-touch scan in their ways | every hot lookup hits | 1.0000 | `make test` (iso_admission) |
| Replay of eight waiters per miss, half updates | none set | 6.86 cycles between responses of a row, 0.246 responses a cycle (slot limit 0.25) | `make test` (perf_merge_miss) |
| W use, 16 queued write-backs | none set | 100% | `make test` (perf_writeback) |
| Read shares at weights 4:2:1:1 while two tenants also have writes waiting, memory port alone | within 5% | 0.500, 0.250, 0.125, 0.125 | `make test` (axim) |
| AR picks of other tenants while a tenant waits, writes waiting | at most the AR term (7, 9, 10, 10) | 3, 3, 7, 7 | `make test` (axim) |
| Sent write-back entry whose key is probed in every slot, last W beat to the entry's release | none set (test limit 12 cycles) | 2 to 5 cycles | `make test` (wbuf, wbuf_full) |
| HITS, MISSES, ADMITS, REJECTS, WB_BYTES and DECERRS over a directed sequence | exact | exact, full and layout size | `make test` (iso_hit_miss*) |
| All features under random traffic, 50,000 requests a seed | every response and image correct | pass on full size seeds 1 to 4, layout size, inference top and caps above the pool | `make test` (top_stress*) |
| All features under random traffic against a memory that pauses R bursts, sets them aside or defers them | every response and image correct | pass on full and layout size seeds 1 and 2, inference top seed 1 | `make test` (axi_r_stress_*) |
| Setup slack of the full-size training top, slow corner, synthesis estimate | 0 ps or more at 480 MHz | +46.6 ps, 566,747 cells, 243 macros (commit e3cdfe3) | `make synth` |
| Setup slack of the full-size inference top, slow corner, synthesis estimate | 0 ps or more at 480 MHz | +37.8 ps, 349,818 cells, 227 macros (commit e3cdfe3) | `make synth SYNTH_TOP=bzt_infer_top SYNTH_FILES=rtl/bzt_infer.f` |
| Training top layout at the layout size, WC and BC corners | no negative setup or hold slack, routed, no DRC violation | setup -13.5 and +705.5 ps, hold +46.5 and +14.5 ps, 0 router violations, 0 unrouted nets (commit 992d6a0) | `make pnr-layout-train pnr-check-train` |
| Routed training netlist equal to its RTL | proved | proved in 918 s, 21,240 compare points (commit 992d6a0) | `make pnr-equiv-train` |
| Inference top layout at the layout size, WC and BC corners | no negative setup or hold slack, routed, no DRC violation | setup +103.1 and +752.9 ps, hold +42.6 and +12.4 ps, 0 router violations, 0 unrouted nets (commit 174feea) | `make pnr-layout-infer pnr-check-infer` |
| Gate-level test of the synthesized layout-size netlists | passes | training: the reset test and tb_rows pass; inference: the reset test and tb_infer_lookup pass (commit 992d6a0) | `make pnr-gate-train pnr-gate-infer` |
| Tag, MSHR and write-back rules at two tenants, four sets, four ways, four MSHRs | proved | bounded only: no counterexample to depth 24 (mshr with R, forward and write errors, wbuf with any probe stream) and 18 (tagpipe), every cover reached | `make formal` |
| Retirement of an allocated MSHR and write-back entry, environment with memory latency 6 and no stall | within the stated bound (97 and 68 cycles at this size) | first MSHR held at most 48 cycles (depth 58, errors allowed); first write-back entry at most 40 cycles (depth 47) | `make formal` (mshr:bound, wbuf:bound) |
| Deliberate one-line faults caught by their unit's test | 30 | 29 caught, 1 proved equivalent | `make mutants` |
| Line and branch coverage of `rtl/`, and every cover bin of the test plan | at least 90% each, every bin hit | 100.0% of lines (646), 99.7% of branches (1,200 of 1,204), every bin hit, 3 waived points | `make coverage` |
| Protocol models | no error | both pass | `make model` |

## Known issues

| Item | Reason |
|---|---|
| CI takes about an hour against the half-hour aim | the coverage check builds each harness test on its own (about four CPU minutes each); the whole check ran about 45 minutes on the shared machine |
| Coverage in CI runs each test once, at full size where it also runs at the layout size | every entry on every seed (`COVERAGE_ARGS=--all`) takes well over an hour; it was not run in full |
| Four branch points not hit | two early-return arms of `port_of` in the data array bank, which Verilator does not count although fills and write-back reads take them; the copy into a write-back entry that waits until its age limit (`bzt_mshr`); the saturation of the checking counter of a draining write-back entry's hold (`bzt_wbuf`, simulation only) |
| Formal checks are bounded, and the retirement bounds reach only the first MSHR and the first write-back entry | a later allocation plus the bound lies beyond the depth that decides within the time budget, and abc pdr decided neither the rules nor a bound |
| The write-back retirement bound leaves out errors and the poison store | with them the bound job's last step was undecided after 18 minutes |
| Training top layout misses setup at the slow corner: best -13.5 ps (commit 992d6a0), second attempt -17.6 ps (commit 98d641b) | inputs carry the hold buffers that the ideal port clock asks for; the first miss was `pwrite_i` to the csr counters, which now decode a counter write in the setup cycle, and the second is the csr descriptor writes and the payload RAM write data of ingress. `make pnr` therefore fails |
| Inference layout and routed equivalence not run on the present RTL | the last inference layout (commit 174feea) met timing; the training runs took the time left |
| Gate-level tests run on synthesized netlists only, without delays | the routed netlists are compared with the RTL by the equivalence checker instead |
| Layout ports timed against an ideal clock | inputs carry the clock-tree delay as hold padding and outputs lose it from setup; the layout tool's aligned port clock takes one latency over both corners and failed fast-corner hold by 273 ps in a trial |
| Data errors are injected through the flop model of the data RAMs only | builds with RAM macros and the tag, fill-buffer and write-back RAMs are not reached by the backdoor |
| Write-pool room of the fill buffer rests on an assertion | the two entries kept for R and forwarded beats are checked by the pool-overflow assertion, not by argument |
| Counter wrap is not tested | software can only clear a counter, and the soonest wrap (`WB_BYTES`) needs 2^24 write-backs, about four hours of simulation |
| Read shares at the layout size follow the weights only with the default memory | with R pauses, bursts set aside or deferred, the 16 MSHRs limit the reads (weight 4 gets 0.45 to 0.46), and the Interface specification ties shares to weights only while reads wait at the port; the 5% check stays on the full size under every memory |
| Update-miss read bandwidth at the layout size is 35% | no target is set for the layout size, which has 16 MSHRs |
| W use in a flush of every row is 80% | a copy-in of the walk takes the beat banks ahead of W reads |
