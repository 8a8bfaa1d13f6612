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
| sw/bzt_regs.h | register header for software |

## Building and testing

The checks run by CI are

    make lint test elab mutants

`make lint` runs Verilator with `-Wall` and slang over each shipped build,
with every waiver and its reason in `rtl/lint.vlt`. `make test` runs the
self-checking tests listed in `dv/tests.txt` and ends with a count of passed
and failed runs. `make elab` reads the design for synthesis and refuses
latches, combinational loops, undriven and multiply driven nets.
`make mutants` applies each deliberate one-line fault of `dv/mutants.tsv`
to a copy of the tree and runs it against its unit's test, for the units
listed in `dv/mutant_units.txt`. These faults are test bugs made on purpose
and never touch the product. `make model` runs the protocol models (it needs the Rumur model checker and is
not part of CI). The tools behind each step and their versions are listed in
`tools/README.rst`.

## Status

See the known issues below. The results listed here are the only ones
measured so far.

| Result | Target | Measured | Make target |
|---|---|---|---|

## Known issues

| Item | Reason |
|---|---|
