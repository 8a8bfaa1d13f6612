Verification
============

The block is verified at the top level by a module-based SystemVerilog
testbench. It drives the ports of ``bzt_train_top`` or ``bzt_infer_top``
through bus-functional models, and checks every response and the final memory
image against a transaction-level reference model written from the Interface
specification alone. Units with their own testbenches are listed in
``dv/tests.txt`` beside the top-level tests.

Testbench
---------

The harness ``tb_top`` (``dv/tb/tb_top.sv``) instantiates the block, the
memory model, one host model per tenant and an APB master. Each test is a small
top module (``tb_<name>``) that instantiates the harness and runs its sequence
with the harness tasks. The inference top is chosen by the define
``BZT_INFER`` and the layout size by ``BZT_LAYOUT``, each set by a file list.

.. list-table:: Testbench components
   :header-rows: 1

   * - File
     - Component
     - What it does and checks
   * - ``dv/tb/bzt_axi_mem.sv``
     - AXI4 memory
     - Sparse image of 64-byte lines, whose unwritten lines hold a fixed
       function of the address. Fixed or random read and write latency (80 to
       400 cycles by default), R beats of different IDs interleaved, B out of
       order, up to 64 reads and 64 writes outstanding, random AR, AW and W
       ready. SLVERR or DECERR by address range or once at an address. It
       checks the burst fields, ID reuse, WLAST and strobes, that RREADY and
       BREADY are never low out of reset, that no AR overlaps a write awaiting
       B, and that no AW overlaps a read in flight or a write awaiting B.
   * - ``dv/tb/bzt_host.sv``, ``dv/tb/bzt_host_port.sv``
     - hosts and port
     - One host per tenant holds 16 request and 8 payload credits, sends
       requests and payloads in order, and grants response credits at a random
       rate. The port picks one request and one payload beat a cycle among the
       tenants, drives a random ``rsp_tready_i``, and assembles responses. It
       checks that no response starts without a credit, that credits never
       exceed their depth, that a response is never interleaved, and that a
       beat is held until it is taken.
   * - ``dv/tb/bzt_apb.sv``
     - APB4 master
     - Write, read, and write expecting ``PSLVERR``, with helpers for table
       descriptors, way masks, weights, counters and maintenance commands.
   * - ``dv/model/bzt_ref_pkg.sv``, ``dv/model/bzt_ref_fp.c``
     - reference model
     - Row values in acceptance order, read from the memory model when a row
       is first used. It predicts the status and data of every response
       (DECERR from the descriptors, POISON for keys the test marks), checks
       that each accepted request gets exactly one response with its tag,
       opcode, length, status and data, and that a tenant's responses to one
       row come in acceptance order. FP32 and BF16 addition runs in C over DPI
       with rounding to nearest even, subnormals kept and canonical NaNs.
   * - ``dv/tb/bzt_stub_train.sv``
     - uncached stand-in
     - A behavioural training top that serves each request straight from
       memory. The harness self-tests run against it.

The harness also checks that every ready, valid and credit output is low
while ``rst_ni`` is low, and stops a test with an error when its cycle
watchdog expires. A test prints ``tb_<name>: PASS`` only when every check
passed and every accepted request was answered.

Generated inputs
----------------

``dv/gen/gen_traces.py`` writes the files in ``dv/tests/cases/`` from fixed
seeds with NumPy and ml_dtypes. Run it from the repository root with
``python3 dv/gen/gen_traces.py``. Each file names its generator in its first
lines.

.. list-table:: Generated files
   :header-rows: 1

   * - File
     - Contents
   * - ``fp_vectors.hex``
     - FP32 and BF16 addition vectors (specials, subnormals, exact ties) with
       the NumPy float32 and ml_dtypes bfloat16 sums
   * - ``pay_fp32.hex``, ``pay_bf16.hex``
     - 32 update payload rows in each format
   * - ``zipf_trace.hex``, ``zipf_image.hex``
     - 3,000 requests with Zipf-distributed rows (exponent 1.2) over an FP32
       table of 4,096 rows, 15 percent updates, and the expected image of every
       updated row after accumulation in trace order
   * - ``scan_trace.hex``, ``scan_image.hex``
     - 1,600 requests scanning 768 rows of a BF16 table with a hot set of 16
       rows that takes every update, and its expected image

Running the tests
-----------------

``make test`` runs every test listed in ``dv/tests.txt`` on its seeds and
writes one log per run under ``build/test``. To run one test, give its top, its
file list and the C model to the simulator, for example with the command in
``SIM_CMD`` of the tool settings::

    $(SIM_CMD) -f dv/tb/train.f dv/model/bzt_ref_fp.c --top tb_rows --seed 1

Use ``dv/tb/train_layout.f`` or ``dv/tb/infer.f`` for the other builds. Every
test draws its random choices from the seed, so a failing seed repeats.

Tests
-----

.. list-table:: Top-level tests
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beyond the scoreboard
   * - ``tb_rows``
     - Lookup and update hits and misses in FP32 and BF16, update payloads
       with infinities, NaNs and subnormals, back-to-back lookups and updates
       merging into a pending miss, then 3,000 random requests from four
       tenants with random backpressure, a flush of everything and more
       traffic
     - memory image equals the model after the flush
   * - ``tb_review_rmw``
     - Update then lookup of a resident row in consecutive slots, and a
       random mix of 60 percent updates over six rows per table
     - memory image after flush
   * - ``tb_review_victim``
     - An update and lookups of a reserved victim, swept across the cycles
       around its MSHR's retirement (one way in the mask, memory latency 100)
     - memory image after flush
   * - ``tb_review_wbread``
     - A dirty row evicted by a one-way mask, looked up from the write-back
       buffer, dropped, and looked up again while its write awaits a B held
       300 to 400 cycles
     - no AR overlaps the write, image after flush
   * - ``tb_review_fillbuf``
     - 600 update misses, each followed by an update, a lookup and an update
       of the same row back to back, over four tenants with interleaved R
     - RREADY never low, image after flush
   * - ``tb_model_cases``
     - The directed cases of the protocol models that can be reached from the
       ports: a rejected update written back and looked up while B is held,
       the same with an error on B, a clear of a poisoned key with a clean
       copy resident, flush, update, flush and evict, and a second lookup
       swept around the retirement of the first
     - one AR per fill in the last case, image after flush
   * - ``tb_maint``
     - Random traffic with 60 to 70 percent updates, a flush of everything,
       an invalidate of everything, and a flush while traffic arrives
     - image after each command, and rows read back after invalidate
   * - ``tb_decerr``
     - Lookups and updates to a disabled table, to a table of another
       tenant, one row past the row count and at the largest row index, then
       the same tables enabled and disabled again
     - ``DECERRS`` of the tenant
   * - ``tb_fill_error``
     - SLVERR on every fill of ten rows, one SLVERR or DECERR fill with merged
       lookups and updates, and an error on B during a table flush followed
       by ``POISON_CLEAR``
     - ``ERR_STATUS`` and ``ERR_ROW`` for the fill error and the write error
   * - ``tb_reset``
     - Reset asserted between clock edges in mid-traffic, three times, with a
       request presented through reset so that it is taken in the first cycle
       after it
     - outputs low in reset, the first request answered with DECERR because
       the descriptors are reset, image after flush
   * - ``tb_trace``
     - The Zipf trace on tenant 0 and the scan trace on tenant 1, with
       disjoint way masks and random backpressure
     - image after flush equals the NumPy image bit for bit, and rows never
       updated keep their contents
   * - ``tb_perf_hit``
     - 16 lookups of resident rows one at a time, then 20,000 lookups of 64
       resident rows
     - ``MEASURE hit_latency_cycles`` (limit 12) and
       ``MEASURE hit_port_utilisation`` (target 0.95)
   * - ``tb_perf_miss``
     - 6,000 lookups of distinct rows spread over every tenant, memory
       latency fixed at 150 cycles
     - ``MEASURE miss_read_bandwidth`` (target 0.90)
   * - ``tb_shares``
     - Four tenants at weights 4:2:1:1 looking up distinct rows continuously,
       memory latency 150 cycles, read bytes counted over 100,000 cycles
     - ``MEASURE share_tenant<t>``, each within 5 percent of its share
   * - ``tb_perf_update_miss``
     - Every way filled with a dirty row, then 6,000 update misses of
       distinct rows spread over every tenant, memory latency fixed at 150
       cycles. Each row is first looked up once with an empty way mask, so
       that its sketch estimate can beat a dirty victim's
     - ``MEASURE update_miss_read_bandwidth`` (target 0.90) and
       ``update_miss_write_bandwidth``, one read and one write per miss, the
       ``MISSES`` and ``WB_BYTES`` counters, image after flush
   * - ``tb_perf_update_shares``
     - Every way filled with dirty rows, then four tenants at weights 4:2:1:1
       sending update misses continuously, memory latency 150 cycles, read
       bytes counted over 100,000 cycles
     - ``MEASURE update_share_tenant<t>``, each within 5 percent of its share,
       image after flush
   * - ``tb_perf_isolation``
     - A Zipf tenant (exponent 1.0 over 262,144 rows, ways 7:0) alone for
       131,072 lookups, then a scanning tenant on ways 15:8 starts. Both age
       every 8,192 lookups in sketch regions of their own. Each window holds
       32,768 lookups drawn from equal slices of the distribution with a
       fixed seed
     - ``MEASURE isolation_hit_rate_change`` between the window just before
       the scan and the window with it (limit 0.01). The hit rate is the
       change of ``HITS`` read over APB divided by the lookups of the window,
       so merges count as misses
   * - ``tb_infer_lookup``
     - Inference top: miss, merge and hit on every tenant, decode errors, and
       4,000 random lookups with a failing row and backpressure
     - scoreboard only

The hosts follow the credit rules of the Interface specification: a response
credit granted in the cycle in which a response starts counts for it, and
``pay_tready_o`` may be low in the first cycle after reset.

The self-tests ``tb_axi_mem_self`` (the memory model against a simple
manager with its own shadow image) and ``tb_ref_fp_self`` (the C rounding
against the generated vectors) run without the block. The harness self-tests
run ``tb_rows`` and ``tb_trace`` against the uncached stand-in.

Cover points
------------

The cover points of the test plan are covergroups in ``dv/tb/bzt_cover.sv``.
The module is bound into the harness by the coverage build only, and samples
the ports of the block and, where a point is internal, the unit interfaces
named in the Microarchitecture page and a few registers of the sketch unit.
Each group is built at the first clock edge of the harness that runs, and
its bins are read from the coverage data by the report of ``make coverage``
(Verilator's ``get_coverage()`` returns 0). The model also prints, at the
end of every test, the requests answered by opcode and status and the number
of per-row order checks made.

.. list-table:: Covergroups and the tests expected to reach them
   :header-rows: 1

   * - Group
     - Bins
     - Sampled from
     - Tests
   * - ``response_cg``
     - opcode x status (OKAY, POISON, DECERR) x table format
     - last response beat, with the format of the table at acceptance
     - ``tb_rows``, ``tb_trace``, ``tb_fill_error``, ``tb_decerr``
   * - ``decerr_cg``
     - opcode x cause (disabled, wrong owner, row out of range)
     - keyhash check result
     - ``tb_decerr``
   * - ``miss_cg``
     - opcode x MSHR allocation or merge
     - tagpipe command to mshr
     - ``tb_rows``, ``tb_review_fillbuf``
   * - ``forward_cg``
     - opcode x allocation from a write-back entry, or held for a write
       awaiting B
     - tagpipe command to mshr
     - ``tb_review_wbread``, ``tb_model_cases``
   * - ``retire_cg``
     - placed clean or changed, rejected and dropped, rejected and written,
       admitted clean row not placed (the no-allocate fallback), fill error
     - tagpipe retirement and its outcome
     - ``tb_perf_update_miss``, ``tb_fill_error``
   * - ``maint_cg``
     - flush and invalidate of a table, a tenant and all, poison clear of a
       table and of all, a refused command, a command under traffic
     - APB writes of ``MAINT_CMD`` and ``POISON_CLEAR``
     - ``tb_maint``, ``tb_fill_error``, ``tb_model_cases``, stress test
   * - ``error_cg``
     - SLVERR and DECERR on R and on B
     - memory port
     - ``tb_fill_error``, ``tb_model_cases``
   * - ``error_log_cg``
     - every error code
     - error events into csr
     - ``tb_fill_error``, ``tb_reset``, backdoor and quota tests
   * - ``uncorrectable_cg``
     - uncorrectable word read by a lookup hit, an update hit and a
       write-back
     - data array completions and the write-suppressed event
     - backdoor tests of uncorrectable words
   * - ``quota_cg``
     - a tenant holding exactly its cap of response rows, MSHRs and
       write-back entries
     - quota counters of egress, mshr and wbuf
     - quota tests at their caps
   * - ``aging_cg``
     - end of an aging window, start of a sweep, a lookup of the tenant
       whose region is being swept
     - sketch epoch and sweep registers
     - ``tb_perf_isolation``
   * - ``reset_cg``
     - reset with reads, writes or responses outstanding, and a request in
       the first cycle after reset
     - reset, memory port and reference model
     - ``tb_reset``, stress test

Coverage
--------

``make coverage`` runs every test of ``dv/tests.txt`` on its seeds under
Verilator with line, branch and covergroup coverage, merges the data with
``verilator_coverage``, and prints the line and branch figures of each unit
of ``rtl/`` and the hits of every cover bin. A line or branch point counts as
hit when a test hit it in any build, unit tests included, and the figures
count points as Verilator places them (a block of statements is one line
point, each arm of an ``if`` or ``case`` one branch point). It fails when the line or branch
total is below 90 percent, when a bin is not hit, when a test fails that is
not listed in ``dv/known_failures.txt``, or when a build, a data file or a
section of the report is missing. The merged data is left in
``build/coverage/merged.dat`` and the annotated sources in
``build/coverage/annotated``, where ``%000000`` marks a point never hit.

The builds set the run time, so the tests of a top-level file list share one
build. Every test module of ``dv/tb/train.f`` (and likewise of
``train_layout.f``, ``infer.f``, ``infer_layout.f`` and ``stub.f``) is a top
of one binary, and each run names its test with ``+test=tb_<name>``. The
harness of every other test waits in ``start`` with its clock stopped. A unit
test gets a build of its own. That gives 27 builds for the 47 tests. Set
``COVERAGE_JOBS`` for the number of builds at a time (4 by default).

A point is left out of the figures only when no shipped build can reach it.
Each such waiver stands in ``dv/coverage_waivers.txt`` with its reason, and
the report prints how many points each waiver removed.

Coverage results
~~~~~~~~~~~~~~~~

``make coverage`` has not completed here yet. Its first run shared the 8
cores with other work at a load average of 50 to 88. Under that load the
unit builds took 1 to 20 minutes each, the inference builds 6 to 9 minutes,
and the builds of ``train.f`` and ``train_layout.f`` passed the build time
limit (then 40 minutes) while still compiling, so the 20-minute budget of
the target could not be checked. Every test that ran passed: the unit tests
of csr, keyhash, sketch, axim, gradacc, quota, ram and secded, both
inference tests, the harness self-tests and the memory and rounding
self-tests.

The figures of that partial data are below. They are not the target's
figures, because the training top-level tests and the unit tests of
ingress, tagpipe, mshr, dataarr, wbuf, maint and egress had not run.

.. list-table:: Line and branch points hit, partial run
   :header-rows: 1

   * - Data
     - Line
     - Branch
   * - unit tests listed above, inference and harness tests
     - 92.5 percent (1,127 of 1,218)
     - 87.9 percent (1,594 of 1,814)

In the same data the bins of ``response_cg``, ``decerr_cg``, ``miss_cg``
and ``retire_cg`` that lookups reach were hit, and every bin that needs an
update, a maintenance command, a write, a reset under traffic, aging or a
quota cap was not, as expected of tests that do not send them.

Review and model findings
-------------------------

.. list-table:: Findings and the tests that cover them
   :header-rows: 1

   * - Finding (Design review)
     - Test
   * - 1, read-modify-write ordering (``top_update_then_lookup``,
       ``top_update_reserved_victim``, ``top_random_same_row``)
     - ``tb_review_rmw``, ``tb_review_victim``
   * - 2, read overtaking a superseded write-back
       (``top_writeback_then_miss_lookup``)
     - ``tb_review_wbread``, ``tb_model_cases``, and the memory model's
       overlap check in every test
   * - 3, flush completion with evictions during the walk
     - ``tb_maint`` (flush under traffic)
   * - 4, write errors poison the key (``top_b_error_poison``,
       ``top_poison_clear``)
     - ``tb_fill_error``, ``tb_model_cases``. The uncorrectable-word half
       is not tested.
   * - 6, write-back entries and update-miss bandwidth
       (``perf_update_miss_bandwidth``)
     - ``tb_perf_update_miss``, which fails (see Results)
   * - 7, payload rows and update-miss shares (``perf_update_miss_shares``)
     - ``tb_perf_update_miss``, ``tb_perf_update_shares``
   * - 9, fill buffer accesses with merged update misses
       (``perf_update_miss_merged``)
     - ``tb_review_fillbuf`` with the RREADY check
   * - 10, flush, update, flush (``top_flush_update_flush``)
     - ``tb_model_cases``
   * - 11, held fill behind a failed write (``top_held_fill_write_error``)
     - ``tb_model_cases``
   * - 16, clear with a clean copy resident (``top_poison_clear_clean_copy``)
     - ``tb_model_cases``
   * - Protocol models, ``top_lookup_at_retirement``
     - ``tb_model_cases``

Results
-------

Every top-level test and self-test in ``dv/tests.txt`` passed on its listed seeds.
The measured figures below come from ``make test`` (tests ``perf_hit``,
``perf_miss``, ``perf_shares``, ``perf_update_shares`` and ``perf_isolation``,
full size, seed 1). The update-miss bandwidth comes from ``tb_perf_update_miss``,
which is not listed in ``dv/tests.txt`` because it fails, run with the command
under Running the tests at full size and seed 1.

.. list-table:: Measured figures
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - hit latency, cycles
     - at most 12
     - 9
   * - response port utilisation, all hits
     - at least 0.95
     - 1.00
   * - AXI read bandwidth, all misses, 150-cycle memory
     - at least 0.90
     - 0.99
   * - read shares at weights 4:2:1:1
     - within 5 percent of 0.5, 0.25, 0.125, 0.125
     - 0.500, 0.250, 0.125, 0.125
   * - AXI read bandwidth, update misses with dirty victims, 150-cycle memory
     - at least 0.90
     - 0.75 (not met), write bandwidth 0.75
   * - read shares at weights 4:2:1:1, update misses with dirty victims
     - within 5 percent of 0.5, 0.25, 0.125, 0.125
     - 0.500, 0.250, 0.125, 0.125
   * - Zipf tenant hit rate change when a scan on disjoint ways starts
     - at most 0.01
     - +0.0010 (0.5670 alone, 0.5681 with the scan)

Two windows of the Zipf tenant alone gave 0.5679 and 0.5670, so the
measurement repeats to about 0.001. A copy of ``tb_perf_isolation`` with both
way masks set to all ways, run by hand, measured a change of -0.0345, so the
test sees a scan that can take the Zipf tenant's ways.

One target is not met, and its test is kept out of ``dv/tests.txt``:

.. list-table:: Targets not met
   :header-rows: 1

   * - Test
     - Case
     - Expected
     - Seen
   * - ``tb_perf_update_miss`` (full size, seeds 1 and 2)
     - 4,096 dirty rows fill every way. 6,000 update misses of distinct rows
       over eight tenants follow, against a memory with a fixed 150-cycle read
       and write latency and ready always high. Every miss reads its row and
       writes one dirty row (4,096 evict a victim, 1,904 tie with theirs and
       are written back themselves)
     - read beats over the cycles from the first AR to the last R of at least
       0.90
     - 0.6248 (seed 1) and 0.6269 (seed 2). About 24 reads are in flight
       on average, every request queue is full, and ``STALLS`` counts about
       two thirds of the tenants' cycles. Responses, ``MISSES``,
       ``WB_BYTES`` and the image after the flush are correct. Copies of the
       test run by hand gave 0.99 with lookups in place of the updates, 0.60
       with no dirty rows in the cache, and 0.6248 again with a write
       latency of 20 cycles. In them an update miss answered 209 cycles after
       its last R beat under this load, against 16 cycles for a lookup miss
       under the same load and for an update miss sent alone. After the
       MSHR replay engine was changed to read an update's beats in any order
       of free fill-buffer banks, the figure is 0.7503 (seed 1), with about
       29 reads in flight

Three tests failed on the design when they were first run, and each found a
fault that has since been fixed in the RTL:

.. list-table:: Faults found by the top-level tests
   :header-rows: 1

   * - Test
     - Fault, now fixed
   * - ``tb_review_victim`` (full and layout size)
     - A lookup of a row that follows an update of the row, issued while the
       row is the reserved victim of a retiring miss, was never answered, and
       the tenant stopped. The write-back buffer lost a supersede of an entry
       allocated in the same cycle.
   * - ``tb_fill_error``, ``tb_model_cases`` (full and layout size)
     - After ``POISON_CLEAR``, a lookup returned the clean copy left in the
       cache by the failed flush instead of HBM's copy. A clear now runs an
       invalidate of the table and lifts the poison when it completes, so the
       tests wait for ``MAINT_DONE`` after the clear.
   * - ``tb_maint`` (layout size)
     - A write ID was reused before its B during random update traffic. A
       changed row's retirement was offered with a write-back entry that the
       slot before had taken.

Limits
------

The ports offer no way to inject an uncorrectable word into the data array, so
findings 4 (first half), 11 (second half), 13, 14 and 18, and the
``top_uncorrectable_each_beat`` case, are not tested at the top level. The
following are not tested yet: finding 15, the poison store share and
``POISON_FULL``, and the counters other than ``DECERRS``, ``MISSES``,
``ADMITS`` and ``WB_BYTES``. ``HITS`` is read by ``tb_perf_isolation`` but
not checked against a count. Aging runs in ``tb_perf_isolation``, but no test
checks the halving itself. The set of a row is the set hash given in the Interface specification
(section Admission and replacement).
