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
| syn/README.rst | synthesis constraints and results |
| sw/bzt_regs.h | register header for software |

## Building and testing

The checks run by CI are

    make lint test elab mutants

`make lint` runs Verilator with `-Wall` and slang over each shipped build,
with every waiver and its reason in `rtl/lint.vlt`. `make test` runs the self-
checking tests listed in `dv/tests.txt` and ends with a count of passed and
failed runs. `make elab` reads the design for synthesis and refuses latches,
combinational loops, undriven and multiply driven nets. `make mutants` applies
each deliberate one-line fault of `dv/mutants.tsv` to a copy of the tree and
runs it against its unit's test, for the units listed in
`dv/mutant_units.txt`. These faults are test bugs made on purpose and never
touch the product. `make verilate` builds and runs the same tests under
Verilator, which is kept working because it will measure line and branch
coverage. It is not part of CI because its builds take about 20 minutes. `make
model` runs the protocol models (it needs the Rumur model checker and is not
part of CI). The tools behind each step and their versions are listed in
`tools/README.rst`.

## Status

Every unit is in RTL with its own self-checking test, and both tops run end
to end under the top-level testbench, which checks every response and the
memory image after a flush against a reference model. The figures below are
the only results measured so far, each by the make target named.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Unloaded hit latency, request to first response beat | at most 12 cycles | 9 cycles | `make test` (perf_hit) |
| All-hit response port use, 20,000 lookups | at least 95% | 100% | `make test` (perf_hit) |
| All-miss read bandwidth, fixed 150-cycle memory | at least 90% | 99.4% | `make test` (perf_miss) |
| Read shares at weights 4:2:1:1, four tenants missing | within 5% | 0.500, 0.250, 0.125, 0.125 | `make test` (perf_shares) |
| Read shares at weights 4:2:1:1, four tenants missing with updates | within 5% | 0.500, 0.250, 0.125, 0.125 | `make test` (perf_update_shares) |
| Zipf tenant's hit rate when a scanning tenant with a disjoint mask starts | moves by at most 1 point | +0.1 point (0.5670 to 0.5681) | `make test` (perf_isolation) |
| All-miss read bandwidth, update stream with dirty victims, 150-cycle memory | at least 90% | 75.0% (not met) | `make test` (perf_update_miss) |
| Setup slack of the full-size training top, slow corner, synthesis estimate before layout | 0 ps or more at 480 MHz | +34.9 ps, 532,053 cells, 243 macros | `make synth` |
| Deliberate one-line faults caught by their unit's test | 30 | 29 caught, 1 proved equivalent | `make mutants` |
| Protocol models | no error | both pass (11.1 M and 3.6 M states) | `make model` |

Layout (`make pnr`), line and branch coverage, and formal proofs have not been
run. See the known issues.

## Known issues

| Item | Reason |
|---|---|
| A poison clear can remove a later poisoning | a write of the table issued after the clear's invalidate walk that fails before the clear takes effect is cleared with the others; its error is still logged |
| Uncorrectable data words are not tested at the top level | no port injects them; the data array, gradacc and write-back buffer tests inject them at unit level |
| Line and branch coverage not measured | the coverage target, its exclusions and the test plan's cover points are not set up yet |
| Formal proofs not run | the MSHR, write-back and tag rules are concurrent assertions in simulation only; no SymbiYosys proof exists yet |
| Layout not run | `make pnr` (both variants at layout size, both corners, equivalence of the routed netlist, gate-level reset test) does not exist yet; `make synth` gives a synthesis estimate only |
| Update-miss read bandwidth 75.0% against 90% (`perf_update_miss`, listed in `dv/known_failures.txt`) | every update miss costs each fill-buffer bank four accesses (R write, replay read, result write, copy read), so the banks run near full; after the replay engine was made to read beats out of order (62.5% before), about 29 of 64 reads are in flight and the MSHRs are held after replay. Reaching 90% needs one of those accesses removed |
| Write beats of back-to-back writes | W runs at four beats in five cycles per row, because axim names only the head write of its W order |
| `mshr` seed 2 fails under Verilator only | the simulator passes seeds 1 to 17; the cause is not found, and Verilator 5.052 was seen to miscompile queues of unpacked arrays in other testbenches |
| Replay of waiters of one MSHR | an update followed by another waiter of the same MSHR waits for each beat's earlier result |
