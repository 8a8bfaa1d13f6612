Verification
============

Each block is verified at its top level by a module-based SystemVerilog
testbench, which drives the ports through bus-functional models and checks
every response, every request passed on and the final memory image against a
transaction-level reference model. The models and tests are written from the
interface specifications alone. Expected values come from the models, from C
routines called over DPI, or from case files that NumPy and ml_dtypes write
from fixed seeds, never from the design. Only the hardest units have a
testbench of their own. Every test runs with assertions on, from a random
register state, and prints ``tb_<name>: PASS`` only when every check passed
and every accepted request was answered.

Testbench
---------

A test is a small top module (``tb_<name>``) that instantiates its harness as
``tb`` and runs its sequence with the harness tasks. The file list chooses
the top and its size. When a file list defines ``BZT_SHARED_HARNESS``, a
generated top holds one harness, which each test reaches upwards as ``tb``,
and a test waits in ``tb.start()`` unless ``+test=tb_<name>`` names it, so
one build runs every test of its list (section Coverage). Test runs, coverage
builds and the random start state read the harnesses from the table
``HARNESSES`` of ``dv/run_tests.py``.

.. list-table:: Harnesses
   :header-rows: 1

   * - Harness
     - Blocks
     - Inference define
     - Cover points
     - Shared builds
   * - ``tb_top`` (``dv/tb/tb_top.sv``)
     - ``bzt_train_top``, ``bzt_infer_top``
     - ``BZT_INFER``
     - ``dv/tb/bzt_cover.sv``
     - ``harness_*``
   * - ``tb_pool_top`` (``dv/pool/tb/tb_pool_top.sv``)
     - ``bzt_pool_train_top``, ``bzt_pool_infer_top``
     - ``BZT_POOL_INFER``
     - ``dv/pool/tb/bzt_pool_cover.sv``
     - ``pool_harness_*``
   * - ``tb_pool_sys`` (``dv/pool/sys/tb_pool_sys.sv``), in each test
     - pooling engine driving the cache
     - ``BZT_POOL_SYS_INFER``
     - none
     - none
   * - ``tb_ada_top`` (``dv/ada/tb/tb_ada_top.sv``)
     - ``bzt_ada_top``
     - none (one top)
     - ``dv/ada/tb/bzt_ada_cover.sv``
     - ``ada_harness_*``
   * - ``tb_ada_sys`` (``dv/ada/sys/tb_ada_sys.sv``), in each test
     - pooling engine, Adagrad engine and cache in a chain
     - none
     - none
     - none
   * - ``dv/pool/review/pool_review_env.svh``, in each review test
     - pooling engine
     - ``POOL_INFER``
     - none
     - none

Cache
~~~~~

``tb_top`` instantiates the block, the memory model, one host model per
tenant and an APB master, and tests instantiate it through the macro
``BZT_HARNESS``. ``BZT_INFER`` selects the inference top and ``BZT_LAYOUT``
the layout size. The port connections, memory model, host port and APB
master are macros in ``dv/tb/bzt_tb_ports.svh``, which the other harnesses
reuse.

.. list-table:: Cache testbench components
   :header-rows: 1

   * - File
     - Behaviour
     - Checks
   * - ``dv/tb/bzt_axi_mem.sv``
     - Sparse image of 64-byte lines, latency fixed or random (80 to 400
       cycles by default), interleaved R, B out of order, 64 reads and 64
       writes outstanding, random readies, SLVERR or DECERR by address
     - burst fields, ID reuse, WLAST and strobes, Interface specification,
       sections Memory port and Reset
   * - ``dv/tb/bzt_host.sv``, ``dv/tb/bzt_host_port.sv``
     - One host per tenant within its credits, response credits at a random
       rate, payloads held back or sent early, random ``rsp_tready_i``
     - Interface specification, sections Request and credits and Responses.
       A response credit granted in the cycle a response starts counts for
       it, and ``pay_tready_o`` may be low in the first cycle after reset
   * - ``dv/tb/bzt_apb.sv``
     - APB4 master with helpers, and ``abort`` for a transfer cut by reset
     - none
   * - ``dv/tb/bzt_data_backdoor.svh``
     - flips chosen bits of one word in the data RAM's flop model
     - stops a build with RAM macros
   * - ``dv/tb/bzt_tenant_monitor.sv``
     - per tenant reads outstanding, response rows held and each response's
       latency, less the memory time for a miss
     - none
   * - ``dv/tb/bzt_stub_train.sv``
     - behavioural training top for the harness self-tests
     - none

The memory model has three read behaviours, off unless set:

.. list-table:: Read behaviours of the memory model
   :header-rows: 1

   * - Plusarg
     - Behaviour
   * - ``+axi_r_pause=P``
     - after P percent of non-last beats, R valid low for 1 to
       ``+axi_r_pause_max`` cycles (32)
   * - ``+axi_r_step=P``
     - after P percent of such beats the burst is set aside for 1 to
       ``+axi_r_step_max`` cycles (64)
   * - ``+axi_r_defer=P``
     - P percent of bursts get 1 to ``+axi_r_defer_max`` cycles (200) more
       latency and are sent whole, so later bursts overtake them

The reference model (``dv/model/bzt_ref_pkg.sv``) keeps every row's value in
acceptance order and predicts the status and data of every response. It
checks that each accepted request gets one response with its tag, opcode,
length, status and data, and that a tenant's responses to one row come in
acceptance order. For a row whose writes fail it keeps the values the row
can hold. ``dv/model/bzt_ref_fp.c`` does the FP32 and BF16 arithmetic over
DPI (round to nearest even, subnormals kept, canonical NaNs), including the
Adagrad engine's square root, divide and scaling.

The sketch predictor (``dv/model/bzt_sketch_ref_pkg.sv``) models the sketch
of the Interface specification, section Admission and replacement. A lookup
that completes an aging window returns its estimate halved, because its miss
compares it with its victim's on the halved scale. The predictor halves
a region at once, so it holds only while the tenant's previous sweep has
finished.

The harness checks the outputs in reset (Interface specification, section
Reset) and stops a test when its cycle watchdog expires. Shared steps such as
``setup`` and ``drain`` (every request answered, then 300 cycles) are harness
tasks. The includes
``dv/tb/bzt_aw_count.svh`` and ``dv/tb/bzt_miss_stream.svh`` hold processes of
a test module, because a module's random streams depend on the order of its
processes.

Pooling engine
~~~~~~~~~~~~~~

``tb_pool_top`` instantiates ``bzt_pool_train_top``, or
``bzt_pool_infer_top`` under ``BZT_POOL_INFER``, with the row-server model,
the index and gradient stream drivers, an APB master and the reference model
(``dv/pool/model/bzt_pool_ref_pkg.sv``). Its file lists are
``dv/pool/tb/train.f``, ``train_layout.f``, ``infer.f`` and
``infer_layout.f``.

The row server (``dv/pool/tb/bzt_pool_server.sv``) has fixed or random
latency and answers in completion order with each row's order kept. It gives
POISON by row, DECERR by table or at random (status 3 in place of every
other DECERR), returns credits after a random delay, drives random readies,
and can offer beats that answer no request.

The engine's arithmetic comes from ``dv/model/bzt_ref_fp.c``. The unit tests
compare it operand by operand with the independent paths of
``dv/pool/model/bzt_pool_ref_fp.c``: the product taken exactly in double and
rounded once, the product in integers alone, and the BF16 rounding by the
distances to both neighbours. The review tests (``tb_pool_review_*``) include
``dv/pool/review/pool_review_env.svh`` and share no build.

Adagrad engine
~~~~~~~~~~~~~~

``tb_ada_top`` instantiates ``bzt_ada_top`` with a host model, the pooling
tests' row server, the cache's APB master and the reference model
``bzt_ada_ref_model`` (``dv/ada/model/bzt_ada_ref_pkg.sv``), and tests
instantiate it through ``BZT_ADA_HARNESS``. ``dv/ada/tb/train.f`` builds the
full size and ``dv/ada/tb/layout.f`` the layout size (four tenants, 1,024
state words).

.. list-table:: Adagrad engine testbench components
   :header-rows: 1

   * - File
     - Behaviour and checks
   * - ``dv/ada/tb/bzt_ada_host.sv``
     - Host of the engine's tenant within its credits, optionally with
       another tenant's or excess requests. Checks each response's credit,
       tag, opcode, length and order within its row
   * - ``dv/pool/tb/bzt_pool_server.sv``
     - the row server, also checking the row-side credits and that no
       payload starts before its request
   * - ``dv/ada/tb/bzt_ada_backdoor.sv``
     - reads and writes a state word with its check bits in the flop store,
       and stops a test whose store is built from macros

The model keeps the registers, the state store and what the engine owes
each way. Every state word is unknown after reset until an ``INIT`` or
``WRITE`` writes it. The model checks every forwarded request, every payload
beat bit for bit, the row server's beats passed upstream unchanged and the
place of each own response (Adagrad engine interface specification, section
Order). A response that starts while
nothing is owed must be dropped whole and logged once as ``RSP_STRAY``. A
``READ`` may return the word after any prefix of its updates, and a stepped
update of an unknown word counts as a mismatch. The model keeps no time, so
it predicts neither ``STALLS`` nor which event the log keeps when several
come in one cycle. Mismatches are counted in ``errors`` and the first 40 are
reported.

A test reports each port event to the model (``take_request``, ``admit``,
``write_register``, ``row_response_beat`` and the like) in its cycle, in the
order of the engine's counting. The harness checks the Adagrad engine
interface specification, sections Reset, Requests and credits, Requests and
payloads, Fences and Initialising and saving. It takes a command as ended at
the first ``STATE_STATUS`` read that shows it idle, or the first update of an
Adagrad table admitted after it. ``tb.corrupt_word()`` flips one or two bits
of a word through the backdoor only while no update will read it within 100
cycles and no command is busy. ``tb.check_registers()`` compares ``STATUS``,
every counter but ``STALLS``, the interrupt and the error log with the model
at a quiet point. Where several events came since the log was cleared, the
log must hold one of them with ``overflow`` set.

Random initial state
~~~~~~~~~~~~~~~~~~~~

Every test whose harness holds a block starts it from a random two-state
register state drawn from the test's seed. ``dv/run_tests.py`` adds
``SIM_RANDOM_STATE_OPT`` of the tool settings with the seed and the block's
module, and stops a run whose file list names the harness without the
module. An empty ``SIM_RANDOM_STATE_OPT`` runs from the simulator's default
state. The unit tests and the harness self-tests run without it, and under
``make verilate`` every register starts random in any case.

Assertions and bound rules
~~~~~~~~~~~~~~~~~~~~~~~~~~

No test defines ``SYNTHESIS``, so every module's assertions are on in every
run. The rules of section Formal checks are checker modules in
``dv/checkers/``, bound to every instance of their unit, so the same checkers
run in the simulator and in the proofs. In the simulator (parameter
``FullCheck`` clear) the tag and write-back rules check a set, an MSHR or a
write only in the cycle after it changes. A violation is first reported in
the same cycle as by the full check, but a persisting one is reported once.
The proofs bind the same checkers with ``FullCheck`` set and check every set
and pair in every cycle. In paired runs on two cores ``top_stress`` seed 3
took 38 to 54 CPU seconds against 67 to 81 before, and ``tb_rows`` showed no
measurable change. Faults planted in copies of the RTL (deliberate test bugs:
tagpipe never hits in way 1, and ``wbuf_track`` never makes a new write wait
for the older write of its key) were first reported at the same times by the
old and the new checkers in ``tb_tagpipe``, ``tb_rows``, ``tb_wbuf`` and
``tb_wbuf_full``, and only repeats were dropped.

The three register files share ``bzt_apb_port``, which asserts the APB4
handshake rules, and their tests pass with it under ``make test``.

.. list-table:: Checkers bound in the simulator
   :header-rows: 1

   * - Checkers
     - Bound in
   * - tagpipe, mshr and wbuf rules
     - ``tb_tagpipe``, ``tb_mshr``, ``tb_wbuf``, their variants and every
       top-level test of the cache
   * - reorder ring (``bzt_pool_rob_rules``)
     - rob and chain unit tests, review and engine tests, ``pool_sys_*``
   * - gradient buffer (``bzt_pool_grad_rules``)
     - cmd unit tests and the same tests on the training top
   * - ``bzt_ada_state_rules``, ``bzt_ada_credit_rules``
       (``dv/checkers/ada.f``)
     - state rules in ``ada_state*``, credit rules in ``ada_issue``, both in
       ``ada_smoke*``, every ``tb_ada_top`` test and ``ada_sys*``

.. list-table:: Checker settings that differ between simulator and proof
   :header-rows: 1

   * - Setting
     - Simulator
     - Proof
   * - retirement bound (``EnvLatency``, ``EnvStall``, ``RetireBound``)
     - ``HeldLimit`` (50,000 cycles), because no simulation meets the bound's
       assumptions
     - the bound (section Retirement bounds)
   * - data bits compared by the ring and buffer checkers (``DataCheckW``)
     - 512
     - 2
   * - ``StoreFaults`` of the state checker
     - 1, because the tests flip bits through the backdoor
     - 0 in ``ada_state:prove``, 1 in ``ada_state:faults`` and
       ``ada_state:cover``
   * - hashed-set invariants of tagpipe
     - off in ``tb_tagpipe`` (``BZT_TAGPIPE_FREE_SETS``), which places keys
       in sets of its choice
     - on

The gate-level lists bind no checker, because the netlist has no units.

Generated inputs
~~~~~~~~~~~~~~~~

The files in ``dv/tests/cases/`` are written from fixed seeds with NumPy and
ml_dtypes by ``dv/gen/gen_traces.py`` (the cache's), ``dv/pool/gen/``
(``pool_*``) and ``dv/ada/gen/`` (``ada/*``), and each names its generator in
its first lines. Run a generator from the repository root, for example
``python3 dv/gen/gen_traces.py``. ``make cases`` runs every generator into
the build folder and compares the output with ``dv/tests/cases/``. The
Adagrad generators step row-wise Adagrad in NumPy float32 with the pairwise
sum written out level by level and every NaN made canonical after each step.
``gen_ada_sys.py`` takes the pooling engine's and the cache's arithmetic from
the generators of those blocks.

.. list-table:: Generated files
   :header-rows: 1

   * - File
     - Contents
   * - ``fp_vectors.hex``, ``pay_fp32.hex``, ``pay_bf16.hex``
     - FP32 and BF16 sums, payload rows in each format
   * - ``zipf_trace.hex``, ``zipf_image.hex``, ``scan_trace.hex``,
       ``scan_image.hex``
     - a Zipf trace (exponent 1.2, FP32) and a BF16 scan with hot updated
       rows, each with its final image
   * - ``pool_mul.txt``, ``pool_narrow.txt``, ``pool_fwd.txt``,
       ``pool_bwd.txt``
     - products, roundings, forward bags and backward payloads
   * - ``pool_sys_train.txt``, ``pool_sys_infer.txt``
     - Zipf bag traces (exponent 1.1, three tables of tenant 2)
   * - ``ada/ada_rate.txt``, ``ada/ada_steps.txt``, ``ada/ada_seq.txt``
     - factors, steps and request sequences with every expected value
   * - ``ada/ada_zipf_rows.txt``
     - 20,000 Zipf rows (exponent 1.2) over two tables
   * - ``ada/ada_sys.txt``
     - the trace of ``tb_ada_sys`` with every expected value

Running the tests
~~~~~~~~~~~~~~~~~

``make test`` runs every entry of ``dv/tests.txt`` on its seeds, one log a
run under ``build/test``, and ``make test TESTS='pool_*'`` the entries that
match. To run one test by hand, give the simulator its top, its file list and
the C model, for example with ``SIM_CMD`` of the tool settings::

    $(SIM_CMD) -f dv/tb/train.f dv/model/bzt_ref_fp.c --top tb_rows --seed 1

A failing seed repeats. ``make test`` starts one run a core (``TEST_JOBS``,
from ``nproc``), each on one thread (``SIM_RUN_OPT``), and prints each run's
wall and CPU time as it ends. A unit test without C code is compiled once for
all its seeds, which then run one after the other in one slot. Each run is
given a cache folder in the build folder (``build/test/sim_cache``), which
``make test`` empties at its start and removes at its end. The simulator keeps
no compile of a design that loads C code or starts from a random register
state, so every top-level run compiles its own design. On the 79 runs that
can share a compile, the CPU time fell from 145 and 163 s to 118 and 126 s in
two trials. ``make mutants`` does not use the cache, because in a trial every
fault was killed by its first seed.

The wall and CPU time of each run are written to ``build/test/times.txt``,
and a run of some tests keeps the times of the others. The next run starts
its longest runs first by their CPU time, and takes the time of a run missing
there from ``dv/test_times.txt``, which ``dv/run_tests.py --record`` wrote
from a whole ``make test``. CI starts from a fresh clone and uses that file.
A run still going after 1,800 s of wall time (``--timeout``) is stopped and
fails. That limit only catches a stuck process, and the testbench's cycle
watchdog decides that a test hangs. A failing run fails ``make test`` unless
its entry is in ``dv/known_failures.txt``, which names each such test with
its reason.

Tests
-----

The table lists every entry of ``dv/tests.txt`` in its order with its seeds.
Entries ending in ``_layout`` run at the layout size (four tenants, 32 sets
and 16 MSHRs for the cache) and those ending in ``_infer`` on the inference
top. Every harness test compares every response with its reference model,
and every cache test that writes ends with a flush and compares the memory
image with the model. The checks column gives what is checked beyond these.
A section named there is one of this guide where it is one of its own, and
otherwise a section of the interface specification of the block under test.

.. list-table:: Tests of ``dv/tests.txt``
   :header-rows: 1
   :widths: 22 40 38

   * - Entries (seeds)
     - Stimulus
     - Checks
   * - ``ram_sp`` (1, 2)
     - single-port RAM wrapper
     - read data only in the cycle after a read
   * - ``reg_slice`` (1, 2, 3)
     - register slice at random valid and ready rates
     - order, no loss, stable stalled output, one transfer a cycle
   * - ``quota`` (1, 2, 3)
     - quota module
     - a take below the minimum, or below the cap with a spare entry
   * - ``gradacc`` (1, 2, 3)
     - gradient accumulator
     - against ``gradacc_ref.c``
   * - ``csr`` (1, 2, 3), ``csr_layout`` (1, 2)
     - register file
     - against the register header over DPI (``regs_dpi.c``)
   * - ``keyhash`` (1, 2, 3), ``keyhash_layout`` (1, 2)
     - key hash unit
     - the unit test's own checks
   * - ``axim`` (1, 2, 3)
     - AXI manager, DRR at 4:2:1:1 with writes waiting
     - picks against the AR term of the isolation bound
   * - ``sketch`` (1, 2, 3, 4)
     - sketch unit
     - reference counters and the expected admissions
   * - ``ingress`` (1, 2, 3)
     - ingress, payload buffer also at eight tenants
     - port rules model, both places of bank 0's queue filled (required)
   * - ``egress`` (1, 2, 3, 5, 7)
     - egress
     - every response row against a model
   * - ``dataarr`` (1, 2, 3)
     - data array, bank scheduler and SECDED
     - the unit test's own checks
   * - ``secded`` (1, 2)
     - every clean word, every single flip, double flips
     - correction and detection, columns distinct and of odd weight
   * - ``axi_mem_self`` (1, 2)
     - memory model under a simple manager, each read behaviour
     - every beat and the image against the manager's shadow
   * - ``ref_fp_self`` (1)
     - ``bzt_ref_fp.c``
     - against the case files and hand-worked Adagrad cases
   * - ``tagpipe`` (1, 2, 3), ``tagpipe_infer`` (1, 2)
     - tag pipeline
     - tagpipe rules bound
   * - ``mshr`` (1, 2, 3), ``mshr_infer`` (1, 2)
     - MSHR unit, errors, R out of order, poisoned forwards, lookups copied
       from a write-back entry into a second MSHR while the first, retired,
       still has waiters behind a stalled egress
     - mshr rules bound, completions of one key in allocation order
   * - ``harness_rows`` (1, 2), ``harness_trace`` (1)
     - ``tb_rows`` and ``tb_trace`` on the stand-in (``dv/tb/stub.f``)
     - the harness itself
   * - ``maint`` (1, 2, 3)
     - maintenance unit, both builds
     - against a reference model
   * - ``wbuf`` (1, 2, 3), ``wbuf_full`` (1, 2)
     - write-back buffer at proof and full size, poison store
     - a probed sent entry released within 12 cycles of its last W beat, and
       a forwarded entry answering every later probe while its write waits,
       until a newer entry supersedes it
   * - ``top_rows`` (1, 2), ``top_rows_layout`` (1)
     - hits, misses, merges, special payloads, random traffic, a flush
     - the model
   * - ``top_review_rmw`` (1, 2)
     - update then lookup of a resident row in consecutive slots
     - the model
   * - ``top_review_wbread`` (1, 2)
     - lookups of a dirty row from the write-back buffer, B held
     - no AR overlaps the write
   * - ``top_review_fillbuf`` (1, 2)
     - update misses, each followed by requests of its row
     - ``RREADY`` never low
   * - ``top_maint`` (1, 2), ``top_maint_layout`` (1)
     - flush and invalidate of everything, a flush under traffic
     - image after each command, rows read back after the invalidate
   * - ``top_decerr`` (1, 2)
     - every decode error case, tables enabled and disabled
     - ``DECERRS`` of the tenant
   * - ``top_reset`` (1, 2), ``top_reset_layout`` (1)
     - three resets in mid-traffic, a request presented through reset
     - section Reset, that request answered DECERR
   * - ``top_trace`` (1, 2), ``top_trace_layout`` (1)
     - Zipf and scan traces on disjoint masks, backpressure
     - image equal to NumPy's bit for bit, untouched rows unchanged
   * - ``perf_hit`` (1)
     - lone lookups of resident rows, then a hit stream
     - ``hit_latency_cycles``, ``hit_port_utilisation`` (section Results)
   * - ``perf_miss`` (1)
     - lookups of distinct rows, 150-cycle memory
     - ``miss_read_bandwidth``
   * - ``perf_shares`` (1)
     - four tenants at 4:2:1:1 missing, 150-cycle memory
     - ``share_tenant<t>`` within 5 percent
   * - ``infer_lookup`` (1, 2), ``infer_lookup_layout`` (1)
     - miss, merge, hit, decode errors, random lookups, a failing row
     - the model
   * - ``top_review_victim`` (1, 2)
     - requests of a reserved victim swept around its MSHR's retirement
     - the model
   * - ``top_fill_error`` (1, 2)
     - SLVERR on fills, merged waiters, a failed B in a flush
     - ``ERR_STATUS``, ``ERR_ROW``, ``MAINT_DONE`` after ``POISON_CLEAR``
   * - ``top_model_cases`` (1, 2)
     - the protocol models' reachable cases
     - one AR per fill
   * - ``perf_isolation`` (1)
     - Zipf tenant alone, then beside a scan on disjoint ways
     - ``isolation_hit_rate_change``
   * - ``perf_update_shares`` (1)
     - update misses of four tenants at 4:2:1:1, every way dirty
     - ``update_share_tenant<t>`` within 5 percent
   * - ``perf_update_miss`` (1)
     - update misses of distinct rows with dirty victims
     - ``update_miss_read_bandwidth``, ``update_miss_write_bandwidth``,
       one read and one write a miss, ``MISSES``, ``WB_BYTES``
   * - ``top_poison_window`` (1, 2)
     - poisoned keys around a ``POISON_CLEAR``'s done
     - HBM's copy after the first clear, POISON until the second
   * - ``perf_writeback`` (1)
     - W held under 16 queued rows, then a flush of 4,096 dirty rows
     - ``writeback_w_use_*``, no idle W cycle in the 16 queued writes
   * - ``iso_admission`` (1, 2), ``iso_admission_layout`` (1)
     - one-way mask, admission and aging cases, a one-touch scan
     - counters against the predictor, the scan only in ``MISSES`` and
       ``REJECTS``, ``scan_hot_hit_rate_*``
   * - ``iso_quota`` (1, 2), ``iso_quota_layout`` (1)
     - a flood at its cap, at the pool, without credits, AW held off
     - section Isolation bound
   * - ``iso_stall`` (1, 2), ``iso_stall_layout`` (1)
     - hit streams beside a tenant stalled on credits or a payload
     - section Isolation bound
   * - ``iso_wbfull`` (1, 2), ``iso_wbfull_layout`` (1)
     - a filler fills the write-back buffer, another tenant misses
     - section Isolation bound
   * - ``iso_counters`` (1, 2), ``iso_counters_layout`` (1)
     - a late payload, hit streams, random requests
     - ``STALLS`` within -1 to +4 of the wait, section Counters
   * - ``iso_reprogram`` (1, 2), ``iso_reprogram_layout`` (1)
     - weights and way masks rewritten under traffic
     - ``reprogram_*_share_tenant<t>`` within 5 percent, no row lost
   * - ``top_data_errors`` (1, 2), ``top_data_errors_layout`` (1),
       ``infer_data_errors`` (1, 2)
     - one and two bit flips in every path, a full poison share
     - section Errors
   * - ``top_corner_wb_update`` (1, 2), ``top_corner_wb_update_layout`` (1)
     - update swept in 8-cycle steps across its row's write-back
     - the row written back
   * - ``top_corner_way_mask`` (1, 2), ``top_corner_way_mask_layout`` (1)
     - a mask shrunk with dirty rows in the removed ways
     - ways through the backdoor, ``HITS`` and ``MISSES``
   * - ``top_corner_fill_merge`` (1, 2), ``top_corner_fill_merge_layout`` (1)
     - fill errors on merged groups, a lookup swept across one
     - one log entry a fill, the row neither placed nor written, the victim
       kept
   * - ``top_corner_flush_updates`` (1, 2),
       ``top_corner_flush_updates_layout`` (1)
     - flushes and invalidates under an update stream
     - every row in memory holds the updates accepted before the command
   * - ``sketch_sweep`` (1)
     - a counter looked up just after its window ends
     - halved value plus the increment, some sweep writes dropped (required)
   * - ``top_review_impl`` (1, 2), ``top_review_impl_layout`` (1)
     - implementation review cases
     - POISON around a failing B, ``PSLVERR`` and ``MAINT_STATUS.refused``
   * - ``perf_mixed_miss`` (1, 2)
     - lookups and updates taking turns, dirty victims
     - ``mixed_miss_read_bandwidth``, ``mixed_miss_write_bandwidth``
   * - ``perf_merge_miss`` (1)
     - eight requests to each row, 150-cycle memory
     - ``merge_*`` figures, ``merge_response_rate`` at most 0.25
   * - ``top_stress`` (1, 3, 4), ``top_stress_order`` (2),
       ``top_stress_layout`` (1, 3), ``top_stress_infer`` (1, 2),
       ``top_stress_error_count`` (14),
       ``top_stress_layout_error_count`` (2),
       ``top_stress_caps`` (1, 2), ``top_stress_caps_layout`` (1)
     - every feature at once, ``+caps_above_pool`` for the caps entries.
       The order and error-count seeds once found faults, now fixed
     - section Stress test
   * - ``axi_r_stress_pause``, ``axi_r_stress_step``,
       ``axi_r_stress_defer``, ``axi_r_stress_layout_pause``,
       ``axi_r_stress_layout_step``, ``axi_r_stress_layout_defer`` (1, 2
       each), ``axi_r_stress_infer_step`` (1),
       ``axi_r_iso_quota_pause``, ``axi_r_iso_quota_step``,
       ``axi_r_iso_quota_defer`` (1, 2, 3 each),
       ``axi_r_iso_quota_layout_pause``, ``axi_r_iso_quota_layout_step``,
       ``axi_r_iso_quota_layout_defer`` (1, 2 each),
       ``axi_r_iso_stall_pause``, ``axi_r_iso_stall_step``,
       ``axi_r_iso_stall_defer`` (1, 2, 3 each),
       ``axi_r_iso_stall_layout_pause``, ``axi_r_iso_stall_layout_step``,
       ``axi_r_iso_stall_layout_defer`` (1, 2 each),
       ``axi_r_iso_wbfull_pause``, ``axi_r_iso_wbfull_step``,
       ``axi_r_iso_wbfull_defer`` (1, 2 each),
       ``axi_r_iso_wbfull_layout_step`` (1),
       ``axi_r_iso_reprogram_pause``, ``axi_r_iso_reprogram_step``,
       ``axi_r_iso_reprogram_defer`` (1, 2 each),
       ``axi_r_iso_reprogram_layout_step``,
       ``axi_r_iso_reprogram_layout_defer`` (1 each),
       ``axi_r_perf_shares_pause``, ``axi_r_perf_shares_step``,
       ``axi_r_perf_shares_defer`` (1 each)
     - stress at 20 percent, isolation and share tests at 30 percent of
       each read behaviour
     - each bound against the test's own figures. Layout-size
       ``tb_iso_reprogram`` reports shares without a limit (16 MSHRs limit
       its reads)
   * - ``iso_hit_miss`` (1, 2), ``iso_hit_miss_layout`` (1, 2)
     - one tenant, each step drained (table below), a failed write at MSHR
       cap 1
     - the counts below, POISON, one ``WRITE`` event, the MSHR freed within
       5,000 cycles
   * - ``mshr_replay`` (1)
     - replay with a fill buffer answering every read
     - each lookup within 8 cycles of its last R beat with exactly the beats
       it missed, POISON waiters, a merged lookup at most 12 cycles later
   * - ``top_review_wbfwd_error`` (1, 2),
       ``top_review_wbfwd_error_layout`` (1)
     - requests copied from a write-back entry whose B fails
     - copies answered with the row, ``WRITE`` logged, POISON until a clear,
       every round reaching the case
   * - ``top_review_wbfwd_retired`` (1, 2, 3),
       ``top_review_wbfwd_retired_layout`` (1)
     - requests to a row in the write-back buffer after an earlier copy
       retired, with W held: refused admission, spaced requests, placement
       and a second eviction, a failed B, random requests
     - each answered within 120 cycles (200 in the random part) with no AR
       of the row, POISON after the B error, the model and the image
   * - ``top_review_wbfwd_order`` (1, 2, 3),
       ``top_review_wbfwd_order_layout`` (1)
     - lookups of a row held in the write-back buffer, the later ones
       allocated after the first copy retired unplaced, behind replayed
       waiters of other tenants' misses, gaps of 0 to 40 cycles
     - per-row response order, each answered within 3,000 cycles with no
       AR of the row, the case reached
   * - ``top_credit_errors`` (1, 2), ``top_credit_errors_layout`` (1)
     - requests and payloads beyond the credits, 300 response credits
     - sections Request and credits and Error log, 255 responses started
   * - ``top_reset_writes`` (1, 2), ``top_reset_writes_layout`` (1)
     - resets with writes, a read and a response outstanding
     - section Reset, the first request answered DECERR
   * - ``top_quota_caps`` (1, 2), ``top_quota_caps_layout`` (1)
     - MSHR cap 2, then write-back cap 1
     - at most 2 reads of its table outstanding, and 2 reached
   * - ``pool_csr`` (1, 2, 3), ``pool_csr_infer`` (1, 2)
     - pooling register file
     - against the register header over DPI
   * - ``pool_cmd`` (1, 2, 3), ``pool_cmd_infer`` (1, 2)
     - intake, framing and the gradient buffer
     - entry packing over DPI, gradient rules bound
   * - ``pool_issue`` (1, 2, 3), ``pool_issue_layout`` (1, 2),
       ``pool_issue_infer`` (1, 2)
     - issue unit, with credit returns that were never spent, also in a
       cycle with a take
     - the unit test's own checks, and one ``CREDIT_SURPLUS`` event for
       each cycle with such a return, the return left uncounted
   * - ``pool_scale`` (1, 2, 3)
     - backward payload scaling
     - both C paths
   * - ``pool_lanes`` (1, 2, 3)
     - multiply and narrowing lanes
     - both C paths and hand-worked cases
   * - ``pool_out`` (1, 2, 3)
     - output unit
     - a model, with the bag counters
   * - ``pool_chain`` (1, 2, 3), ``pool_chain_layout`` (1, 2)
     - ring, accumulate and output together
     - ring rules bound
   * - ``pool_mac`` (1, 2, 3)
     - accumulate loop over several value profiles
     - the unit test's own checks
   * - ``pool_rob`` (1, 2, 3), ``pool_rob_layout`` (1, 2),
       ``pool_rob_ring4`` (1, 2), ``pool_rob_tenant_cut`` (1, 2),
       ``pool_rob_tenant_cut_layout`` (1)
     - reorder ring, also at four slots and with ``+tenant_cut``
     - ring rules bound
   * - ``pool_review_p1`` (1, 2), ``pool_review_p1_layout`` (1)
     - gradient rows around their bags' entries
     - Design review, section Pooling engine, P1
   * - ``pool_review_p2`` (1, 2), ``pool_review_p2_layout`` (1),
       ``pool_review_p2_infer`` (1, 2)
     - empty and refused entries, framing, gradient rows
     - P2
   * - ``pool_review_p3`` (1, 2), ``pool_review_p3_layout`` (1),
       ``pool_review_p3_infer`` (1)
     - ``TENANT`` writes under traffic and when idle
     - P3, refused and logged under traffic
   * - ``pool_review_p4`` (1, 2), ``pool_review_p4_layout`` (1),
       ``pool_review_p4_infer`` (1)
     - engine and row server reset together
     - P4
   * - ``pool_review_p5`` (1, 2)
     - special and random operands through every arithmetic unit
     - P5, against a reference with canonical NaNs
   * - ``pool_review_p5_engine`` (1, 2),
       ``pool_review_p5_engine_layout`` (1),
       ``pool_review_p5_engine_infer`` (1)
     - those values in bags of both directions and formats
     - P5 through the whole engine
   * - ``pool_ref_self`` (1)
     - both C files
     - every path against the case files
   * - ``pool_rows`` (1, 2), ``pool_rows_layout`` (1), ``pool_rows_infer``
       (1, 2)
     - registers, refused accesses, directed bags
     - registers after reset, the model
   * - ``pool_stress`` (1, 2, 3), ``pool_stress_layout`` (1),
       ``pool_stress_infer`` (1, 2)
     - random bags, backpressure, row errors, format and tenant writes
     - the model
   * - ``pool_reset`` (1, 2), ``pool_reset_infer`` (1)
     - resets in mid-traffic
     - section Reset
   * - ``pool_first_cycle`` (1, 2), ``pool_first_cycle_layout`` (1),
       ``pool_first_cycle_infer`` (1, 2),
       ``pool_first_cycle_own_credit`` (1, 2),
       ``pool_first_cycle_own_credit_infer`` (1)
     - every port's access in the first cycle after reset, ``+own_credit``
       pulsing the engine's own credit bits
     - section Reset, and ``CREDIT_SURPLUS`` for the own credits
   * - ``pool_tenant_cut`` (1, 2), ``pool_tenant_cut_layout`` (1),
       ``pool_tenant_cut_infer`` (1, 2)
     - tenant changes of an idle engine with responses cut
     - one ``RSP_TAG`` a cut response of its tenant, none for others, the
       engine idle with every credit
   * - ``pool_grad_between`` (1, 2), ``pool_grad_between_layout`` (1)
     - gradient rows arriving during their bags
     - entries of every backward bag taken both before and after its row
   * - ``pool_perf_fwd`` (1), ``pool_perf_fwd_slow`` (1)
     - forward bags at a 20 and a 400-cycle row server
     - response-port use
   * - ``pool_perf_bwd`` (1)
     - backward bags with their rows
     - payload-port use
   * - ``pool_latency`` (1)
     - one bag at a time
     - last response to first output beat
   * - ``pool_perf_bags`` (1)
     - one-entry bags each way
     - bags per cycle on the output
   * - ``pool_perf_bags_latency`` (1), ``pool_perf_bags_latency_infer`` (1)
     - one-entry backward bags, forward on the inference top, at row-server
       latencies 1 to 58 in steps of three and drawn from 1 to 60
     - bags per cycle on the output at each latency
   * - ``pool_sys_train`` (1, 2), ``pool_sys_train_small_ring`` (1, 2),
       ``pool_sys_train_full`` (1)
     - training trace through engine and cache, with a flush and an
       invalidate
     - every pooled row, payload and the image against NumPy
   * - ``pool_sys_infer`` (1, 2), ``pool_sys_infer_small_ring`` (1, 2),
       ``pool_sys_infer_full`` (1)
     - inference trace through engine and cache
     - every pooled row against NumPy
   * - ``ada_ref_self`` (1)
     - the Adagrad model on every case file, planted faults
     - every value bit for bit, the faults flagged, the rest passed
   * - ``ada_rate`` (1, 2, 3)
     - special, near-tie and random rate inputs, a reset in flight
     - k bit for bit exactly ``RateLatency`` (33) cycles after its input
   * - ``ada_state`` (1, 2, 3), ``ada_state_macros`` (1, 2),
       ``ada_state_full`` (1)
     - state store in flops and macros, commands, bit flips, resets
     - state rules bound, ``READ`` value in range, command end within
       ``FenceDrainCycles`` + n
   * - ``ada_intake`` (1, 2, 3)
     - other tenants, excess requests, fences, resets
     - a cycle model, every credit home after each round, a lone lookup's
       credit 3 cycles after it, 18 listed cases reached
   * - ``ada_lanes`` (1, 2, 3)
     - ``bzt_ada_norm`` and ``bzt_ada_scale`` on case files and specials
     - G bit for bit 32 cycles after beat 0, each beat against -(k x g), a
       beat every cycle at full rate
   * - ``ada_csr`` (1, 2, 3), ``ada_csr_layout`` (1, 2)
     - every field, commands, counters, log, random accesses, resets
     - a cycle model and the header over DPI, section Register map, listed
       cases reached
   * - ``ada_issue`` (1, 2, 3)
     - issue and response units with an out-of-order row server, strays
     - order, exact credit counts, error logging, a payload beat in 95
       percent of full-rate cycles, a lone lookup two cycles after its
       flight entry, 25 listed cases reached
   * - ``ada_rsp_stray`` (1)
     - a stray tag leaving the input slice as its tag is forwarded
     - no ``RSP_STRAY``, then one with nothing owed, ``drained_o`` and
       ``rsp_idle_o`` high
   * - ``ada_smoke`` (1, 2), ``ada_smoke_full`` (1)
     - registers, commands and mixed requests, in-order row server
     - ``STATUS``, counters, log and the most updated word
   * - ``ada_rows`` (1, 2), ``ada_rows_layout`` (1)
     - directed updates, errors, strays, ``TENANT`` writes, credits
     - every error code logged, no stray reaching the host, 255 credits
       held
   * - ``ada_stress`` (1, 2, 3), ``ada_stress_layout`` (1, 2)
     - random requests, errors, commands, bit flips, setting writes
     - every stepped word read back at the end
   * - ``ada_fence`` (1, 2), ``ada_fence_layout`` (1)
     - ``INIT`` and ``WRITE`` with requests around the access cycle
     - section Fences, an update admitted just before the access cycle and
       one held
   * - ``ada_reset`` (1, 2), ``ada_reset_layout`` (1)
     - resets in mid-traffic, an update in the first cycle after each
     - section Reset, each first-cycle update served
   * - ``ada_rsp_credits`` (1, 2), ``ada_rsp_credits_layout`` (1)
     - response credits before and across ``TENANT`` switches
     - requests complete without a further grant, the count saturated, the
       ``STATUS`` credits after each switch
   * - ``ada_credit_surplus`` (1), ``ada_credit_surplus_layout`` (1)
     - credit pulses at the engine's tenant while idle
     - one ``CREDIT_SURPLUS`` a cycle with such a pulse, counts unchanged,
       traffic after each step completing
   * - ``ada_perf_update``, ``ada_perf_hot``, ``ada_latency_lookup``,
       ``ada_latency_update`` (1 each)
     - ``tb_ada_perf`` with ``+measure=``, 20-cycle row server
     - section Results
   * - ``ada_sys`` (1, 2), ``ada_sys_full`` (1)
     - pooling engine, Adagrad engine and cache in a chain
     - section Adagrad engine system test

.. list-table:: Counter changes of ``iso_hit_miss`` by step
   :header-rows: 1

   * - Step
     - ``HITS``
     - ``MISSES``
     - ``ADMITS``
     - ``REJECTS``
   * - 24 misses into free ways
     - 0
     - 24
     - 24
     - 0
   * - two lookups of each
     - 48
     - 0
     - 0
     - 0
   * - merged lookups and updates
     - 0
     - 2
     - 2
     - 0
   * - 8 update hits
     - 8
     - 0
     - 0
     - 0
   * - a row looked up 16 times against a newcomer looked up twice on one
       way
     - 15
     - 3
     - 1
     - 2
   * - the dirty row's update miss
     - 0
     - 1
     - 1
     - 0
   * - the newcomer over it, and the lookup of the dirty row
     - 0
     - 2
     - 1
     - 1

In ``iso_hit_miss`` ``DECERRS`` rises by 8 over the 8 DECERRs, and
``WB_BYTES`` by 256 for the evicted row and by 2,304 for the flush of 9 rows.

The Adagrad tests clear counters and the log only at quiet points, because
the specification does not give the cycle in which a port event reaches a
counter, and only ``ada_credit_surplus`` and ``ada_issue`` return row
credits never spent. ``STALLS`` of the Adagrad engine is not
checked, because its model keeps no time. Faults of the Adagrad unit tests'
kind were also planted by hand in copies of intake (9), lanes (10), issue
(12) and csr (6), and each was reported on seed 1.

Isolation bound
~~~~~~~~~~~~~~~

The latency limits come from the Interface specification, section Isolation
between tenants. With N other tenants sending requests, their weights adding
up to W and at most M MSHRs held among them, the delay they add to each
request of the quiet tenant is at most B, the sum of these terms:

.. list-table:: Terms of the isolation bound
   :header-rows: 1

   * - Term
     - Cycles
   * - issue slots of the other tenants, and one slot already started
     - 4 (W + N - 1) + 3
   * - AR picks of the other tenants
     - W + N - 1
   * - replayed waiters of the other tenants' fills, when M is not zero
     - 4 (M + 2)
   * - other tenants at the response port, and one response under way
     - 4 N + 3

No test runs a maintenance walk while it measures. ``interference_bound`` in ``dv/tb/bzt_iso_common.svh`` computes B
and prints its terms. A latency passes when it is at most the largest
latency of the same kind (hit or miss) of the same tenant measured alone in
the same test, plus B, a miss being measured less its memory time. While
they measure, the tests keep to the specification's conditions, and every
check fails when the ports show the quiet tenant past its MSHR or
response-row minimum. Traffic in which another tenant hits is measured with
no bound. With deferred bursts the quiet misses of ``tb_iso_quota`` and
``tb_iso_stall`` are spaced by the largest deferral to keep the quiet tenant
within its minimums. The quiet tenant of ``tb_iso_wbfull`` has a write-back
minimum of 0, so its miss is not allocated instead of waiting and the bound
applies to it.

.. list-table:: Limits of the isolation tests (layout size in parentheses)
   :header-rows: 1

   * - Test
     - Limits
   * - ``tb_iso_quota``
     - W = 1, N = 1. B is 119 (47) at the flood's cap (M = 24 (6)), 151 (63)
       at the pool (M = 32 (10)) and 119 (47) without credits. The quiet
       tenant holds at most 8 (2) reads and 4 (2) response rows. The flood
       reaches exactly its cap of reads, the pool, and 16 (4) response rows
       without credits. With AW held off it makes 24 to 30 (6 to 12) reads,
       and the quiet tenant's two lookups of its changed rows count two
       misses. ``RREADY`` never low
   * - ``tb_iso_stall``
     - W = 1, N = 1. Without credits M = 16 (4) and B is 87 (39). With the
       payload held M = 0 and B is 15. The first tenant holds at most 4 (2)
       reads and 16 (4) response rows, the stalled tenant exactly 16 (4) rows
       and 9 requests while its payload is held. ``RREADY`` never low
   * - ``tb_iso_wbfull``
     - W = 1, N = 1, M = 24 (16), so B is 119 (87). Each miss with the buffer
       full adds one to ``MISSES`` and ``ADMITS`` only, and no AW handshake
       occurs while AW is held off. After the drain the filler has 24
       misses, 24 rejects and 6,144 ``WB_BYTES``, and the quiet tenant one
       hit, one miss, one admit and 256 ``WB_BYTES``

Stress test
~~~~~~~~~~~

``tb_stress`` sends at least 50,000 accepted requests a seed from every
tenant in two reset epochs, each drawing a new configuration:

* tables: two or three a tenant, FP32 or BF16, large enough that most
  requests miss, one wrapping at the top of the address space, hot rows,
  updates on the training top and about 1.5 percent DECERR;
* tenants: random masks, weights, minimums and caps (with
  ``+caps_above_pool`` some caps above the pool), sketch regions and aging
  windows;
* memory: 80 to 400 cycles, interleaved R, B out of order, random readies,
  SLVERR or DECERR on fills and writes of chosen rows, and in the second
  epoch one tenant with more failing rows than its poison share;
* hosts: rates redrawn at random, payloads held or sent early, and one
  tenant granting no response credit for long stretches.

Under traffic workers write flushes, invalidates and ``POISON_CLEAR`` at
random times and rewrite way masks and weights. A refusal fails the test
unless another command was busy or the same place finished a poison clear
less than 5,000 cycles before. Each epoch ends with a drain, a flush of
everything and the counter check, and the second starts with reset asserted
under traffic and maintenance. The checks are:

* every response. A row whose writes fail holds the value built by its
  updates answered OKAY or, once the block may have dropped it, HBM's value,
  and its responses may be POISON;
* after each maintenance command every row in scope holds in HBM a value it
  had between the command's write and its completion, and after the final
  flush HBM equals the model;
* per tenant and epoch, ``DECERRS`` equals the model's DECERRs,
  ``HITS + MISSES`` lies between the distinct rows answered OKAY and the
  requests answered without DECERR, ``MISSES`` is at least the tenant's AR
  bursts and ``ADMITS + REJECTS`` equals ``MISSES``. ``WB_BYTES`` summed over
  the tenants is 256 times the AW handshakes, because a write-back may be
  charged to a tenant other than the row's owner;
* ``ERR_COUNT`` equals the failed fills plus the failed writes, and in the
  second epoch at most the failed fills plus twice the failed writes,
  because a failed write may add a ``POISON_FULL`` event;
* a row of a wholly poisoned table whose writes succeed keeps its value;
* after the reset, ``MAINT_STATUS``, ``MAINT_DONE``, ``ERR_STATUS``, the way
  masks, ``HITS`` and ``MISSES`` read their reset values.

For investigation, plusargs such as ``+requests=N`` and ``+no_fill_errors``
change the run.

Adagrad engine system test
~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_ada_sys`` (``dv/ada/sys/``) places the Adagrad engine between
``bzt_pool_train_top`` and ``bzt_train_top``, with the memory model at 80 to
400 cycles. ``ada_sys`` runs the cache and store at the layout size and
``ada_sys_full`` at full size. The seed sets the stream rates, the output
backpressure and the memory latencies. All tables belong to tenant 2: 5 and
6 (FP32, 6 sharing state words with 5), 17 and 45 (FP32 and BF16, raw), 40
(BF16), and 50 and 51 (FP32 and BF16).

The trace is sent in five runs, each after the engine reads idle with every
credit home (``STATUS`` 0x00081001).

.. list-table:: Runs of the system test
   :header-rows: 1

   * - Run
     - Before
     - Under traffic (after n bags)
   * - 1
     - ``LR`` 0.1, ``EPS`` 1e-8, ``INIT`` of 5, 6, 40
     - flush of table 5 (64)
   * - 2
     - ``LR`` 0.05, ``EPS`` 1e-3, ``WRITE`` of a word of 5 and 40
     - ``INIT`` of 40 (24), flush of the tenant (60)
   * - 3
     - none
     - ``CTRL.enable`` clear for 3,000 cycles (32), invalidate of 40 (64)
   * - 4
     - ``INIT`` of 50, 51, special values in the trace
     - flush of table 51 (32)
   * - 5
     - SLVERR on two rows each of 5 and 17, DECERR on two each of 40 and 45
     - flush of the tenant (24)

The ``INIT`` under traffic rewrites a region no update of its run reaches,
and every other command and setting comes with the chain drained, so the
expected values do not depend on timing. Every request of a failing row is
answered POISON (Interface specification, section Errors). The state step of
a stepped update answered POISON stays. A POISON forward bag's data is not
compared (Pooling engine interface specification, section Output).

The harness checks the links against the harness rules of section Adagrad
engine, with no stepped update admitted while ``CTRL.enable`` is clear,
stepped payloads bit for bit against the generator, raw payloads equal to
the pooling engine's, every output beat, and at the end every updated row,
no write of a failing row, every state word by ``READ`` and the counters of
all three blocks. The cache's ``ERR_COUNT``
lies between 1 and the requests of failing rows. No error interrupt is raised
before the first failing row, and all three are raised at the end. The test
sends no error on B, no RAM fault, no other tenant's request and no reset,
and the engine makes no own response.

Corner cases
~~~~~~~~~~~~

The corner cases of the requirements run in the ``top_corner_*`` entries and
``sketch_sweep``. The findings of the design review and the protocol models name their tests
in the Design review document.

Results
-------

The figures below were measured by ``make test`` on seed 1 at full size
unless named otherwise, and every measured target is met. The
pooling engine's figures were measured again, unchanged, in
``make test TESTS='pool_*'`` on commit 5c87dac.

.. list-table:: Measured figures of ``make test``
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Entry
   * - cache hit latency, cycles
     - at most 12
     - 11
     - ``perf_hit``
   * - cache response-port use, all hits
     - at least 0.95
     - 1.00
     - ``perf_hit``
   * - AXI read bandwidth, all misses, 150-cycle memory
     - at least 0.90
     - 0.99
     - ``perf_miss``
   * - the same, update misses with dirty victims
     - at least 0.90
     - 0.925, write bandwidth 0.927
     - ``perf_update_miss``
   * - the same, half lookups and half updates with dirty victims
     - at least 0.90
     - 0.993 (0.994 on seed 2), write bandwidth 0.987 (0.980)
     - ``perf_mixed_miss``
   * - read shares at weights 4:2:1:1, lookups and then update misses
     - within 5 percent of 0.5, 0.25, 0.125, 0.125
     - 0.500, 0.250, 0.125, 0.125 in both
     - ``perf_shares``, ``perf_update_shares``
   * - Zipf tenant's hit rate change when a scan on disjoint ways starts
     - at most 0.01
     - +0.0013 (0.5662 alone, 0.5675 with the scan)
     - ``perf_isolation``
   * - eight waiters a miss: cycles between a row's responses, last R to
       last response, responses a cycle
     - none set (the replay issues one beat a cycle)
     - 8.40, 85.2, 0.246
     - ``perf_merge_miss``
   * - W use, 16 queued write-backs and a flush of 4,096 rows
     - none set
     - 1.00 and 0.80
     - ``perf_writeback``
   * - pooling response-port use, 20,000 rows, 20 and 400-cycle row server
     - at least 95%
     - 100% and 100%
     - ``pool_perf_fwd``, ``pool_perf_fwd_slow``
   * - pooling payload-port use, 20,000 updates
     - at least 95%
     - 100%
     - ``pool_perf_bwd``
   * - pooling output latency, 24 samples
     - at most 16 cycles
     - 12 cycles
     - ``pool_latency``
   * - one-entry bags, 1,900 each way
     - one bag per 4 cycles
     - 4.0 cycles a bag both ways
     - ``pool_perf_bags``
   * - Adagrad row payload cycles with a beat, Zipf rows and one hot row
     - at least 95%
     - 100% (80,000 beats in 80,000 cycles) and 100%
     - ``ada_perf_update``, ``ada_perf_hot``
   * - lone lookup, host request port to row request port, 64 samples
     - at most 6 cycles
     - 5 in every sample
     - ``ada_latency_lookup``
   * - lone update, last host payload beat to row request port
     - at most 128 cycles
     - at most 84, 82.1 on average
     - ``ada_latency_update``
   * - update, payload credit pulse to row request port
     - at most 152 cycles
     - at most 78 (also in ``ada_perf_hot``)
     - ``ada_perf_update``
   * - row held from its payload credit pulse to its last payload beat (H)
     - at most 150 cycles
     - at most 83 in both rate runs
     - ``ada_perf_update``, ``ada_perf_hot``

The flush figure of ``perf_writeback`` is bound by the walk, which copies one
dirty row every five cycles, not by W. Two windows of the Zipf tenant alone
gave 0.5679 and 0.5670, so that measurement repeats to about 0.001.

.. list-table:: Tenant isolation figures of ``make test`` (``iso_*``, seed 1, layout size in parentheses where it differs)
   :header-rows: 1

   * - Figure
     - Limit
     - Measured
   * - flood's reads outstanding at cap 24 (6), and at the pool
     - the cap, reached, and 32 (10)
     - 24 (6) and 32 (10)
   * - flood's response rows without credits, cap 16 (4)
     - the cap, reached
     - 16 (4)
   * - flood's reads with AW held off
     - 32 (14)
     - 31 (13)
   * - quiet tenant's largest miss alone, then at the flood's cap, at the
       pool and without credits
     - alone plus 119, 151, 119 (47, 63, 47)
     - 20, then 27, 23, 27 (20, then 27, 27, 27)
   * - first tenant's hit stream alone, beside a tenant without credits,
       beside one holding its payload
     - alone plus 87 (39), then plus 15
     - 8,012, 8,012 and 8,012 cycles
   * - that stream's largest hit and miss latency in the three cases
     - alone plus 87 (39), then plus 15
     - hits 71, misses 20 in every case
   * - miss whose dirty victim meets a full write-back buffer
     - alone plus 119 (87)
     - 20, as alone
   * - hot rows' hit rate alone and with a one-touch scan
     - every hot lookup hits
     - 1.0000 and 1.0000
   * - ``STALLS`` over a payload 504 cycles after its update
     - 503 to 508
     - 504
   * - read shares after writing 4:2:1:1, then 1:1:4:2
     - within 5 percent
     - 0.500, 0.250, 0.125, 0.125, then 0.125, 0.125, 0.500, 0.250
       (0.4998, 0.2500, 0.1251, 0.1251, then 0.1251, 0.1251, 0.4999, 0.2499)
   * - second tenant's rows in the removed ways, before and after the first
       tenant's misses
     - none lost
     - 64 and 64

Under the read behaviours of the memory model each limit is the quiet
tenant's own miss alone (20 cycles, or 22 on seeds 2 and 3 with deferred
bursts) plus B.

.. list-table:: Quiet tenant's largest miss less memory time, ``axi_r_iso_quota_*`` of ``make test``, largest over the seeds, limit in parentheses
   :header-rows: 1

   * - Memory
     - At the flood's cap
     - At the pool
     - Without credits
   * - pauses, seeds 1 to 3
     - 26 (139)
     - 29 (171)
     - 26 (139)
   * - bursts set aside, seeds 1 to 3
     - 26 (139)
     - 25 (171)
     - 24 (139)
   * - deferred bursts, seeds 1 to 3
     - 23 (141)
     - 24 (173)
     - 23 (141)
   * - pauses, layout size, seeds 1 and 2
     - 23 (67)
     - 25 (83)
     - 23 (67)
   * - bursts set aside, layout size, seeds 1 and 2
     - 21 (67)
     - 24 (83)
     - 23 (67)
   * - deferred bursts, layout size, seeds 1 and 2
     - 23 (67)
     - 23 (83)
     - 22 (67)

Under the same behaviours ``tb_iso_reprogram`` and ``tb_shares`` at full size
kept every share within 2.2 percent of its target (0.1277 against 0.125 with
pauses, seed 2). At layout size ``tb_iso_reprogram`` reported weight 4 at
0.4644 with bursts set aside and 0.4545 with deferred bursts (seed 1), with
no limit.

The gate-level lists define ``BZT_NETLIST``, so the harness instantiates the
synthesized netlist and stops unless it runs at the layout size. The
engines' reset tests (``tb_pool_gate_reset``, ``tb_ada_gate_reset``) start
the netlist from an unknown state, hold reset for 8 cycles, check the
handshake, credit, interrupt and APB outputs known in reset and for 200
cycles after it, the handshake and credit outputs and ``pready_o`` low in
reset, and read the identification registers. With ``tb_pool_rows`` they passed on both pooling
tops (``make pnr-gate-pool_train pnr-gate-pool_infer``, commit ff2879b, seed
1). ``make pnr-gate-ada`` runs ``tb_ada_gate_reset``, ``tb_ada_reset`` and
``tb_ada_rows`` on the Adagrad engine's layout-size netlist from an unknown
state, with ``tb_ada_rows`` leaving out (and saying so) its store fault
section, because the netlist has no backdoor into the store. The routed netlists were proved equal to their RTL (Synthesis, section
Layout results).

Cover points
------------

The cover points are covergroups in ``dv/tb/bzt_cover.sv``,
``dv/pool/tb/bzt_pool_cover.sv`` and ``dv/ada/tb/bzt_ada_cover.sv``, each a
class of groups built by a module that only the coverage build binds into
its harness. A class is used because Verilator samples a group declared in a
module with several instances from one instance only. The report of
``make coverage`` reads the bins (``__vlAnonCG_<group>.<point>.<bin>``) from
the coverage data. An event lasting several cycles is sampled in its first
cycle.

.. list-table:: Cache covergroups
   :header-rows: 1

   * - Group
     - Bins
     - Sampled from
   * - ``response_cg``
     - opcode x status (OKAY, POISON, DECERR) x table format
     - last response beat, format at acceptance
   * - ``decerr_cg``
     - opcode x cause (disabled, wrong owner, row out of range)
     - keyhash check result
   * - ``miss_cg``
     - opcode x MSHR allocation or merge
     - tagpipe command to mshr
   * - ``forward_cg``
     - opcode x allocation from a write-back entry, or held for a write
       awaiting B
     - tagpipe command to mshr
   * - ``retire_cg``
     - placed clean or changed, rejected and dropped, rejected and written,
       admitted but not placed, fill error
     - tagpipe retirement
   * - ``maint_cg``
     - flush and invalidate of a table, a tenant and all, poison clear of a
       table and of all, a refused command, a command under traffic
     - APB writes of ``MAINT_CMD`` and ``POISON_CLEAR``, all strobes set
   * - ``error_cg``
     - SLVERR and DECERR on R and on B
     - memory port
   * - ``error_log_cg``
     - every error code
     - error events into csr
   * - ``uncorrectable_cg``
     - uncorrectable word under a lookup hit, an update hit, a write-back
     - data array completions, write-suppressed event
   * - ``quota_cg``
     - a tenant at exactly its cap of response rows, MSHRs, write-back
       entries
     - quota counters of egress, mshr and wbuf
   * - ``aging_cg``
     - end of an aging window, start of a sweep, a lookup of the tenant
       being swept
     - sketch epoch and sweep registers
   * - ``reset_cg``
     - reset with reads, writes or responses outstanding, a request in the
       first cycle after reset
     - reset, memory port, reference model

The pooling engine's groups sample its ports only, keeping the registers as
written and the row port's requests by the Pooling engine interface
specification, sections Responses and Index entries and bags.

.. list-table:: Pooling engine covergroups
   :header-rows: 1

   * - Group
     - Bins
     - Sampled from
   * - ``pool_bag_cg``
     - bag size (empty, 1, 2 to 8, 9 to 64, over 64) x direction x format
     - index entry with TLAST
   * - ``pool_status_cg``
     - direction x status (OKAY, POISON, DECERR)
     - last output beat (TUSER)
   * - ``pool_entry_cg``
     - lookup, update, an empty bag, an empty entry in a longer bag,
       entries refused as ``FORMAT``, ``DIRECTION`` and ``BACKWARD``
     - every index entry taken
   * - ``pool_flow_cg``
     - a full ring, output backpressure reaching issue, a full gradient
       buffer, a gradient row completed before, between or after its bag's
       entries
     - row, output, index and gradient ports
   * - ``pool_tenant_cg``
     - a ``TENANT`` write that changes the tenant, keeps it, is refused, has
       partial strobes
     - access cycle of a ``TENANT`` write
   * - ``pool_response_cg``
     - each status (3 included), each drop cause, another tenant's, cut by a
       tenant change
     - response port
   * - ``pool_reset_cg``
     - reset with work outstanding, and each port's access in the first
       cycle after reset
     - reset and the first cycle after it

Backpressure reaches issue when the output has been stalled and no request
presented for 32 cycles while an entry waits with credits held. A gradient
row is before its bag when its last beat precedes the bag's first entry, and
after when all the bag's entries came first.

The Adagrad engine's groups sample its ports and its registers as APB shows
them, and keep the intake queue by the Adagrad engine interface
specification, section Requests and credits.

.. list-table:: Adagrad engine covergroups
   :header-rows: 1

   * - Group
     - Bins
     - Sampled from
   * - ``ada_update_cg``
     - table format x Adagrad or raw table
     - every update admitted
   * - ``ada_region_cg``
     - format x place in the region (row 0, last row, between, at or above
       the state row count)
     - every Adagrad update admitted
   * - ``ada_request_cg``
     - lookup, stepped update, raw update
     - row request handshake
   * - ``ada_state_cg``
     - ``INIT``, ``WRITE``, ``READ`` taken, an ``INIT`` or ``WRITE`` within
       38 cycles of a stepped admission, an own POISON whose state came from
       the store or from the update before
     - ``STATE_CMD`` writes, host response port
   * - ``ada_response_cg``
     - own DECERR, own POISON, POISON and DECERR (or status 3) from the row
       server to a stepped update
     - host and row response ports
   * - ``ada_flow_cg``
     - full intake queue (16), gradient buffer (48 rows), flight queue (64),
       no downstream request or payload credit while one waits
     - host and row ports
   * - ``ada_register_cg``
     - a refused ``TENANT``, ``TABLE_STATE_BASE`` or ``TABLE_STATE_ROWS``
       write
     - APB access cycle, all strobes set
   * - ``ada_error_log_cg``
     - every code but ``CREDIT_SURPLUS`` (ten bins)
     - ``ERR_STATUS`` reads with the valid bit set

An update takes its state from the update before when the last stepped
update admitted before it is of the same word and at most seven cycles
earlier. The gradient buffer bin counts rows held in the engine or behind
it. The error log keeps only the first event after a clear, so a code is
sampled only where a test clears the log first.

Coverage
--------

``make coverage`` builds the runs under Verilator with line, branch and
covergroup coverage, merges the data with ``verilator_coverage``, and prints
each unit's line and branch figures and every bin's hits. Only ``rtl/`` is
instrumented (``dv/coverage.vlt``). A block of statements is one line point
and each arm of an ``if`` or ``case`` one branch point, hit when any run, in
any build, size or variant, hit it. The merged data is left in
``build/coverage/merged.dat``, the annotated sources in
``build/coverage/annotated`` (``%000000`` marks a point never hit) and the
points and bins not hit in ``build/coverage/gaps.txt``.

The cache's units are those of the Microarchitecture page, with
``bzt_fp_add`` in gradacc and the packages, ``bzt_quota``, ``bzt_ram_sp``,
``bzt_queued_bank`` and ``bzt_apb_port`` in ``shared``. An engine's units
are named after its files, with ``bzt_pool_cmd_grad`` in ``pool_cmd``,
``bzt_fp_mul`` and ``bzt_fp_narrow`` in ``pool_lanes`` and
``bzt_ada_intake_buffer`` in ``ada_intake``. The engines' tops and cores hold
no point, and a shared leaf counts in the unit that already holds it.

The target fails when the line or branch total is below 90 percent, when a
file of the pooling engine (``rtl/bzt_pool_*.sv``, ``bzt_fp_mul``,
``bzt_fp_narrow``) or of the Adagrad engine (``rtl/bzt_ada_*.sv``) is below
90 percent of its own lines or branches, when a bin is not hit or a
covergroup has no data, when a unit has no points or a point lies in no
unit, and when a test not in ``dv/known_failures.txt`` fails, a build fails
or a data file is missing.

Coverage runs
~~~~~~~~~~~~~

By default, as in CI, ``make coverage`` makes the 13 runs of
``dv/coverage_runs.txt`` on seed 1 from a random register state. CI's
``make test`` leaves them out (``TEST_ARGS=--leave-coverage-runs``), so they
run under Verilator only, and a failure there fails CI. Every other seed
runs only in the simulator, where no coverage is counted.

.. list-table:: Runs of ``dv/coverage_runs.txt``
   :header-rows: 1

   * - Build
     - Runs
   * - ``dv/tb/train.f``
     - ``top_stress``, ``top_decerr``, ``top_credit_errors``,
       ``top_reset_writes``
   * - ``dv/tb/train_directed.f``
     - ``top_data_errors``, the only test that reaches an uncorrectable word
       under an update hit and in a write-back, and a full poison share
   * - ``dv/pool/tb/infer.f``
     - ``pool_rows_infer``, ``pool_first_cycle_infer``,
       ``pool_tenant_cut_infer``
   * - ``dv/pool/tb/train.f``
     - ``pool_stress``, ``pool_reset``, ``pool_perf_fwd_slow``
   * - ``dv/ada/tb/train.f``
     - ``ada_rows``, ``ada_reset``

No inference build of the cache and no layout-size build of the Adagrad
engine is in the list. ``dv/coverage.py`` chooses the list from the data of
candidate runs, and it must be chosen again when the RTL or the tests
change::

    make coverage COVERAGE_ARGS=--candidates TESTS="..."
    make coverage COVERAGE_ARGS=--select TESTS="..."

``--candidates`` runs every entry on its first seed (``--all``: every seed)
and keeps each run's data and CPU times, skipping ``ref_fp_self``, whose
list holds no RTL. ``--select`` takes, one at a time, the run adding the
most points and bins per CPU second until every bin a candidate hit is hit
and lines and branches reach 95 percent of the candidates' points, then
drops runs that later runs made redundant. ``--add`` replaces the runs of
the named tests only, and ``--file-goal 90 --file-pattern 'rtl/bzt_pool_*'``
goes on until each matching file reaches that share. The cache's five runs were chosen from 90
candidates (commit 08c1f30), the pooling engine's six from 15, and the
Adagrad engine's two from 24 (commit 208fd0e, system test left out).

The harness tests of one file list share one build (top ``tb_shared``),
because Verilator gives every instance of the block its own code, and a
unit test keeps its own. Harness builds are compiled at ``-O1`` with
functions split at 200 statements in 12 pieces (``COVERAGE_CFLAGS``,
``COVERAGE_SPLIT``, ``COVERAGE_GROUPS``), except that a harness build whose
runs took under 20 CPU seconds in the simulator (``COVERAGE_QUICK_SECONDS``)
is compiled at ``-O0`` (``COVERAGE_QUICK_CFLAGS``). This took the pooling
engine's inference build and runs from 301 to 202 CPU seconds and the
Adagrad engine's from 571 to 306, with the same coverage. Unit builds are compiled at
``-O0`` and not split (``COVERAGE_UNIT_CFLAGS``), because with split
functions the tagpipe unit test lost a stimulus struct local to a task and
failed in that build only. ``COVERAGE_JOBS``, ``COVERAGE_THREADS`` and
``COVERAGE_RUNS`` set how many builds, compilers and runs go on at once.

Waivers
~~~~~~~

A point is left out only when no passing run of a shipped build can reach it
or Verilator cannot count it. Each waiver stands in
``dv/coverage_waivers.txt`` with its reason, and the report prints the points
it removed and how many were hit. A waiver names a source line, so the other
arm of a waived branch goes with it.

.. list-table:: Waived points
   :header-rows: 1

   * - Points
     - Reason
   * - function ``place_mask`` of ``bzt_csr``
     - evaluated only at elaboration, for the localparam ``PlaceMask``
   * - ``default`` arm of the case on ``decision`` in ``bzt_tagpipe``
     - every path that sets ``decision`` gives one of its six values
   * - the two early-return lines of ``port_of`` in ``bzt_dataarr_bank``
     - Verilator 5.052 never counts the taken arm of an ``if`` whose body is
       a ``return`` in a function, although the dataarr unit test runs it
   * - saturation of ``copy_age_q`` in ``bzt_mshr`` and of ``drain_held_q``
       in ``bzt_wbuf``
     - simulation-only counters read by ``CopyServedInLimit`` and
       ``DrainHoldEnds``, which fail wherever the counter saturates

Coverage results
~~~~~~~~~~~~~~~~

``make coverage`` on the release RTL (that of commit 72abde0, run on main
after the Adagrad engine's fixes) passed with the 13 runs of
``dv/coverage_runs.txt`` in five builds. It hit all 213 cover bins (86 of the
cache, 75 of the pooling engine, 52 of the Adagrad engine), 1,061 of 1,067
line points (99.4 percent) and 2,101 of 2,124 branch points (98.9 percent),
with 11 points waived, 4 of them hit. Every engine file reached at least 90.2
percent of its lines (``bzt_ada_rate``, 37 of 41) and 95.7 percent of its
branches.

The points not hit are not waived, because runs that CI makes in the
simulator only reach them. Among the cache's are three arms that only the
inference variant takes and the weight-0 arms of ``bzt_axim`` and
``bzt_ingress``, all hit by the cache's 90 candidates. No candidate reaches
the saturation arms of the 32-bit counters in ``bzt_pool_csr`` and of the
counter add in ``bzt_ada_csr``, nor the ``default`` of the Adagrad state
unit's command state. Every test that passes under ``make test`` also
passes in its coverage build.

Formal checks
-------------

SymbiYosys proves the tag, MSHR and write-back rules on tagpipe, mshr and
wbuf, each unit alone, at two tenants, four sets, four ways, four MSHRs,
four response rows, four write trackers and four write-back entries, and the
engines' rules on their units. Each rule is one clocked expression
(``assert property`` with ``disable iff`` on the reset, no implication or
sequence), because Yosys reads the design through ``read_slang``. The units'
own assertions are left out, except the MSHR's ``CopyWaitsForNoWrite``,
``TakenErrorCurrent`` and ``NoErrorAfterTaken``, which its harness restates.
Each harness in ``formal/`` drives every input from a free value under
assumptions that follow the unit interfaces of the microarchitecture pages.
``make formal`` runs the default jobs, one a core unless
``FORMAL_PARALLEL`` is set (one job: ``make formal
FORMAL_JOBS=mshr:check``), logs under ``build/formal`` and prints each job's
mode, depth, result and times. A job passes only when SymbiYosys reports
PASS. A counterexample, a cover not reached, an undecided proof, a job past
``FORMAL_TIMEOUT`` (1,200 s) and a job that cannot start all fail.

A prove job of depth k runs k-induction, so a rule proved holds in every
reachable state. In a bounded job (BMC of depth N) the last state checked is
that of step N - 2. Slots are four cycles apart, so depth 24 covers five
slots.

.. list-table:: Formal jobs of ``make formal``
   :header-rows: 1

   * - Job
     - Engine
     - Depth
     - What it runs
   * - ``tagpipe:prove``, ``mshr:prove``, ``wbuf:prove``
     - ``smtbmc bitwuzla``
     - 7, 8, 8
     - unbounded rules and invariants by k-induction
   * - ``mshr:check``
     - ``abc bmc3``
     - 24
     - the four bounded MSHR rules
   * - ``mshr:lookup``, ``mshr:lookupcover``
     - ``smtbmc bitwuzla``
     - 8, 24
     - every MSHR rule but ``MshrHeldInLimit`` by k-induction with lookups
       only, and its covers
   * - ``tagpipe:cover``, ``mshr:cover``, ``wbuf:cover``
     - ``smtbmc bitwuzla``
     - 24
     - rule triggers, error paths, a full-depth trace
   * - ``mshr:bound``, ``wbuf:bound``
     - ``abc bmc3``, and ``abc scorr; bmc3``
     - 58, 47
     - the retirement bound in its bounded environment
   * - ``mshr:reach``, ``wbuf:reach``
     - ``smtbmc yices``
     - 58, 47
     - full-depth cover of that environment, because ``abc bmc3`` does not
       check that the assumptions can still be met
   * - ``pool_rob:prove``, ``pool_grad:prove``
     - ``smtbmc bitwuzla``
     - 3
     - ring and buffer rules, unbounded
   * - ``pool_rob:cover``, ``pool_grad:cover``
     - ``smtbmc yices``, ``smtbmc bitwuzla``
     - 24
     - cover points and the full depth
   * - ``ada_state:prove``, ``ada_state:faults``, ``ada_credit:prove``
     - ``smtbmc bitwuzla``
     - 4, 4, 2
     - state step without and with faults at rest, credit rules, unbounded
   * - ``ada_state:cover``, ``ada_credit:cover``
     - ``smtbmc yices``, ``smtbmc bitwuzla``
     - 48, 16
     - cover points and the full depth
   * - ``ada_credit:saturate``
     - ``smtbmc yices``
     - 262
     - a response credit count saturating at 255

In ``make formal`` every prove job was decided, no check found a
counterexample and every cover point was reached. Jobs outside the defaults
are ``tagpipe:check`` and ``wbuf:check`` (BMC of rules the prove jobs decide
unbounded), ``pool_rob:check`` and ``pool_grad:check`` (BMC to depth 24,
which passed when tried), ``ada_state:check`` and ``ada_credit:check``
(not run), and ``mshr:boundcover`` and ``wbuf:boundcover``. One run of
``mshr:boundcover`` reached the four error covers by step 22 and was stopped
at step 50 after 660 s without a hold close to the bound, so it failed.
``wbuf:boundcover`` was not run.

.. list-table:: Tag, MSHR and write-back rules (U: unbounded, else the BMC depth)
   :header-rows: 1

   * - Rule
     - SVA name
     - Proof
   * - A key is resident in at most one way
     - ``TagKeyInOneWay``
     - U
   * - A key with an open MSHR is not also resident
     - ``TagPendingNotResident``
     - U
   * - The decision compares the keys that retirements placed
     - ``TagReadAgrees``
     - U
   * - No MSHR is allocated for a key that has an open one
     - ``TagAllocOneOpenPerKey``
     - U
   * - A merge goes into the open MSHR of its key
     - ``TagMergeIntoOpen``
     - U
   * - Allocation only inside the tenant's way mask
     - ``TagAllocInMask``
     - U
   * - A victim never has an open MSHR, so never merged waiters
     - ``TagVictimNotPending``
     - U
   * - A victim way is not reserved by another MSHR
     - ``TagVictimNotReserved``
     - U
   * - At most one open MSHR per key
     - ``MshrOneOpenPerKey``
     - U
   * - The key match names the open MSHR of the key, or none
     - ``MshrMatchTruthful``
     - U
   * - No allocation for a key that has an open MSHR
     - ``MshrAllocNoOpenOfKey``
     - U
   * - A merge goes into an open MSHR of its key
     - ``MshrMergeIntoOpen``
     - U
   * - No tenant reserves an MSHR at or above its cap, unless below its
       minimum
     - ``MshrReserveWithinCap``
     - U
   * - An MSHR allocated from a write-back entry waits for no write
     - ``CopyWaitsForNoWrite``
     - U
   * - No AR of a key before the awaited write has its B, nor after that B
       failed
     - ``MshrNoReadBeforeWriteDone``
     - 24, U for lookups
   * - A retirement taken carries the MSHR's current fill error
     - ``TakenErrorCurrent``
     - 24, U for lookups
   * - An MSHR gains no error once its retirement is taken
     - ``NoErrorAfterTaken``
     - 24, U for lookups
   * - No MSHR is replayed while an older MSHR of its key has waiters or
       beats left
     - ``MshrAnswersInKeyOrder``
     - 24
   * - An MSHR allocated by cycle 7 is held at most 48 cycles
     - ``MshrHeldInLimit``
     - 58, bounded environment
   * - One live write-back entry per key
     - ``WbufOneLivePerKey``
     - U
   * - Of two entries of one key the older is superseded
     - ``WbufOlderSuperseded``
     - U
   * - The key probe reports the newest write of the key awaiting B
     - ``WbufProbeShowsWrite``
     - U
   * - The key probe names the unsent entry of the key that no newer entry
       superseded, unless the entry holds an uncorrectable word
     - ``WbufUnsentEntryAnswers``
     - U
   * - At most one write of a key between AW and B
     - ``WbufOneWriteOfKeyInFlight``
     - U
   * - Writes of one key complete in allocation order
     - ``WbufWritesOfKeyInOrder``
     - U
   * - A completion only for a pending write
     - ``WbufDoneForPendingWrite``
     - U
   * - A write-back entry allocated by cycle 4 is held at most 40 cycles
     - ``WbufHeldInLimit``
     - 47, bounded environment

The write-back cap is not a formal rule. With updates, three MSHR rules
stay bounded, because an induction step can start with two update beats of
one entry, bank and response row in flight, and the older one's write clears
the scoreboard bit that the newer one relies on. Two sets of fill-buffer
invariants written to rule this out were not inductive (the last left the
step undecided after 20 minutes), and ``abc pdr`` left the three rules
undecided after 16 minutes. In the harness's second environment
(``lookupenv``), which issues lookups only, ``mshr:lookup`` proves them by
k-induction at depth 8 (52 s) with invariants of each entry's fill stage,
and ``mshr:lookupcover`` (depth 24, 47 s) shows that errored fills and
errored writes still reach a free and an error retirement there. The hold
rules stay bounded because an induction step starts from any hold count, and
bounding each counter by its entry's state was not attempted. ``abc pdr``
did not decide the bounds within five minutes. ``MshrAnswersInKeyOrder``
and its invariants ``MshrNewerOfKeyHeld`` and ``MshrSelectedNotHeld`` stay
bounded, because k-induction at depth 8 failed on ``MshrNewerOfKeyHeld``
without an invariant of the chain of holds, which was not written.

The invariants that make the rules inductive are proved in the same jobs,
and none restricts the environment. Those in the checkers also run in the
simulator:

* tagpipe: ``TagRamHoldsResident``, ``TagOneOpenPerKey``,
  ``TagOpenWaysDistinct``, ``TagOpenWayReserved``, ``TagReservedByOpen``,
  ``TagOnlyBuiltWays``, ``TagResidentInHashedSet``, ``TagOpenInHashedSet``;
* mshr: ``MshrTenantInRange``, ``MshrQuotaCountsHeld``, ``MshrHeldInPool``,
  ``MshrOpenNotRetired``, ``MshrOfferUnused``, ``MshrOfferWhileReserved``,
  ``MshrWaitAgrees``, ``MshrResultAsSent``, ``MshrWaitersValid``,
  ``MshrReplayQueueCount``;
* wbuf: ``WbufTrackerAgrees``, ``WbufRequestsFree``, ``WbufEntriesTracked``,
  ``WbufPendingOrder``, ``WbufKeyWritesChained``.

The harness invariants, proved only, tie each harness's models of the
neighbouring units to the unit. The wbuf harness can send a
copy-in beat while that source's skid is full, which ``CopySkidNoOverflow``
forbids but the proof leaves out, so that harness is looser than the
interface. It also assumes that no forward names an entry whose forward copy
still runs, because tagpipe decides a request to that key as a merge into
the MSHR that the copy fills. Tagpipe's proof does not show this, and the
RTL assertion ``ForwardNotRunning`` of wbuf checks it in every simulation.

Retirement bounds
~~~~~~~~~~~~~~~~~

The hold of an entry is the cycles in which it is valid. The bound jobs
assume memory latency L = 6 and stall K = 0.

.. list-table:: Environment of the bound jobs
   :header-rows: 1

   * - Job
     - Assumed
   * - ``mshr:bound``
     - the four R beats of a fill within L of its AR, forwarded beats and an
       awaited write within L of the allocation, the readies of AR, replay,
       payload, gradacc and the write-back offer never low more than K
       cycles, final rows read oldest first, a slot within K cycles of the
       timer. R beats and writes may fail and forwards may be poisoned
   * - ``wbuf:bound``
     - copy-in beats within L of the allocation, B within L of the last W
       beat, AW and W ready low at most K cycles, probes of any key in every
       slot. No poisoned copy-in, no failing B, the poison store neither
       probed nor cleared (with those errors allowed, step 46 was not
       decided in 18 minutes)

With N\ :sub:`m` MSHRs, N\ :sub:`r` response rows and N\ :sub:`e` write-back
entries, the Microarchitecture page's stage rules give
B\ :sub:`mshr` = max(L + K, R + C) + K + 1 + L + max(R, T) + C + 2, where
R = N\ :sub:`r` (4 (K + 1) + 3), T = N\ :sub:`m` (4 + K) + 3 and
C = 4 (K + 1) N\ :sub:`m`, and B\ :sub:`wbuf` = L + (N\ :sub:`e` - 1)
(5 (K + 1) + L) + (K + 1) (4 N\ :sub:`e` + 1) + 12, which are 97 and 68
cycles at the proof size. The proofs check the tighter 48 and 40 for the
entries the depth reaches (allocated up to cycle N - B - 3, so only the first
MSHR and the first write-back entry). ``mshr:reach`` and ``wbuf:reach`` show
a trace of the full depth. Copies with smaller bounds fail: mshr at 40
(depth 56, step 50) and 32 (depth 48, step 42), and wbuf at 32 (depth 40,
step 38). ``mshr:cover`` and ``wbuf:cover`` show entries freed after each
kind of error.

Pooling engine rules
~~~~~~~~~~~~~~~~~~~~

``bzt_pool_rob_rules`` and ``bzt_pool_grad_rules`` keep their own copy of the
ring or buffer, built from the unit's ports and decisions. ``pool_rob:prove``
and ``pool_grad:prove`` prove every rule below unbounded by k-induction of
depth 3, at four slots and the buffer's four rows, the two 3-cycle bounds
included, because an invariant bounds each wait counter by the work left
ahead of it. The ``.sby`` files map the design to gates, so that data bits no
assertion reads are dropped.

.. list-table:: Reorder ring (rob) and gradient buffer (grad) rules
   :header-rows: 1

   * - Rule
     - SVA names (prefix ``PoolRob`` or ``PoolGrad``)
   * - Allocation at the tail with an id inside the ring, only when free or
       in its own free pulse, at most ``NumSlots`` held
     - ``AllocFree``, ``HeldInRing``
   * - A lookup (update) response taken only by a waiting lookup (update)
       slot, one a cycle, beats written only into a waiting lookup slot
     - ``TakeWaiting``, ``UpdateTakeWaiting``, ``OneTake``, ``WriteWaiting``
   * - Slot states agree with the copy, so no slot completes twice
     - ``StatesAgree``
   * - Slots drain in ring order once complete, four beats in a row with
       record, status so far and data
     - ``DrainInOrder``, ``DrainBeats``
   * - A slot freed after its last drain read, in its fourth beat's cycle,
       one ``slot_free_o`` pulse a drain
     - ``FreeAfterDrain``, ``FreePulse``
   * - ``row_err_o`` reports each drained slot's row error in the cycle
       after the drain starts
     - ``RowError``
   * - A complete head slot with output credits drains within 3 cycles,
       and at the latest in the cycle of the last drain beat of the slot
       before it
     - ``DrainWithin``, ``StartOnTime``
   * - Output credits between zero and ``OutQueueBeats`` (20), held plus
       spent equal to it
     - ``CreditsInRange``, ``CreditsCounted``
   * - (grad) No beat beyond 16, ``grad_rows_o`` counts rows begun and not
       freed
     - ``Room``, ``RowsReported``
   * - (grad) ``grad_present_o`` only while the next backward bag's row is
       whole and fewer than four bags wait for release
     - ``PresentWhole``
   * - (grad) Rows freed in order, only for an unused release, after the
       bag's last entry and its last payload read, within 3 cycles of the
       release
     - ``FreeInOrder``, ``FreeAfterRelease``, ``FreeAfterBag``,
       ``FreeAfterReads``, ``FreeWithin``
   * - (grad) A payload read returns the beat given for that row and beat
     - ``ReadData``

The environment rules ``PoolRobCreditReturnOwed``, ``PoolGradTakenPresent``
and ``PoolGradReleaseForBag`` are assumed by the harnesses and checked in the
simulator. The harnesses also assume reset in the first cycle only,
allocation in ring order, well-formed records, a tenant change only while
issue holds no slot and a well-behaved gradient source. ``PoolRobRingWindow``,
``PoolRobHeldAgree`` and ``PoolRobWaitReady`` also run in the simulator. The
harness invariants show that neither unit holds a second write in a bank
queue, although ``BankQueueDepth`` is 2.

The cover jobs reach a full ring and buffer, waits of the full 3 cycles and
a tenant change after traffic. The rules are proved at four slots and four rows only, compare two bits a beat, cover a
tenant change only while issue holds no slot, and do not check
``rsp_err_o``. Copies of rob or cmd with a slot freed one beat early, the
drain reading the wrong slot, or a row freed without waiting for the reads
failed under ``abc bmc3`` at steps 6, 9 and 9.

Adagrad engine rules
~~~~~~~~~~~~~~~~~~~~

``bzt_ada_state_rules`` is bound to ``bzt_ada_state`` and
``bzt_ada_credit_rules`` to ``bzt_ada_issue``, with port lists shared with
``formal/ada_state.sv`` and ``formal/ada_credit.sv``. The state checker keeps
a shadow of every word (value, poison bit, known), all unknown after reset,
and compares each stepped update's pick with it unless the word is unknown.
For a ``READ`` it keeps the last three values the shadow gives the word while
the ``READ`` runs. The credit checker keeps each tenant's response credit
count as the Adagrad engine interface specification counts it (section
Requests and credits), and the requests sent downstream without a grant.

.. list-table:: Adagrad engine rules
   :header-rows: 1

   * - Rule
     - SVA name
   * - A stepped update picks the poison bit of the last stepped update or
       fence that wrote its word
     - ``AdaStatePoisonSeen``
   * - A stepped update of a word not poisoned picks the value the last
       stepped update or fence wrote
     - ``AdaStateValueSeen``
   * - A ``READ`` returns one of the values kept for it. A poisoned word
       reads uncorrectable, a clean one its value (uncorrectable only after a
       fault), and a word not yet known may read anything
     - ``AdaStateReadSeen``
   * - For each tenant, issue's count equals the specified count: one up a
       cycle after each pulse of its bit, saturating at 255, and one down for
       each request or own response while the tenant is in ``TENANT``
     - ``AdaRspCountKept``
   * - Nothing is spent without a credit
     - ``AdaRspCreditHeld``
   * - Every own response spent exactly one credit, in the cycle before
     - ``AdaRspOwnSpent``
   * - For each tenant, every grant downstream pays for a request of that
       tenant not yet paid for
     - ``AdaRspGrantSpent``
   * - At most one grant a cycle
     - ``AdaRspGrantOneHot``

The state harness assumes, and the simulator checks, ``AdaStateAdmitSpacing``,
``AdaStatePortSpacing``, ``AdaStateFenceRespected``, ``AdaStateCmdWhenFree``
and ``AdaStateAddrInStore``, at ``StateRows`` 4 with the real
``bzt_fp_add``. The proof uses its own model of the store
(``formal/ada_state_store.sv``), in which a written word takes at most two
flipped bits between its writes. ``ada_state:prove`` runs without faults
(``StoreFaults`` 0) and ``ada_state:faults`` with them (``StoreFaults`` 1).
The credit harness takes issue with two tenants and the tenant free in every
cycle, which is more than the specification allows.

``ada_state:cover`` runs with faults and reaches forwarding at distances 4 to
6, poison through the store and through forwarding, every command, fences
waiting for updates, ``READ``\ s of each kind, corrected and uncorrectable
faults, and the full depth (step 47). ``ada_credit:cover`` reaches the last
credit spent by a request and by an own response, grants without credit or
for another tenant, a tenant change with credits held and depth 16.
``ada_credit:saturate`` reaches a count of 255 at step 258.

The faults below were planted in copies of the RTL. They are deliberate test
bugs and never reach the product, and each made its job fail. On a copy
whose forwarded pick drops the poison bit (design review finding A2),
``ada_state:prove`` passed the base case and failed the induction, so the
job failed.

.. list-table:: Deliberate test bugs planted in copies for the Adagrad proofs
   :header-rows: 1

   * - Fault
     - Failed
   * - own responses spend no credit
     - ``AdaRspCountKept``
   * - an own response made without a credit
     - ``AdaRspCreditHeld``
   * - the response credit count not saturating
     - harness invariant of the nonzero flag
   * - a ``READ`` keeping stale data
     - harness invariant of the ``READ`` pipeline
   * - the pick taking uncorrected data
     - harness invariant of the pick

.. list-table:: Run times of ``make formal`` with ``FORMAL_JOBS`` set to the six Adagrad jobs and ``FORMAL_PARALLEL=2``, on a shared machine
   :header-rows: 1

   * - Job
     - Run time
   * - ``ada_state:faults``
     - 339 s
   * - ``ada_state:prove``
     - 164 s
   * - ``ada_state:cover``
     - 145 s
   * - ``ada_credit:saturate``
     - 117 s
   * - ``ada_credit:cover``
     - 16 s
   * - ``ada_credit:prove``
     - 9 s

The state rules are proved at four words only, and the credit rules at two
tenants.

Deliberate faults
-----------------

``make mutants`` applies each one-line fault of ``dv/mutants.tsv`` (old text,
new text, class and test) to a copy of the tree under ``$(BUILD)/mutants`` and
runs its test on every seed of ``dv/tests.txt``. These faults are deliberate
test bugs and never reach the product. A fault is caught when a seed fails,
its cycle watchdog included. A fault that does not build, a run stopped at
the wall-clock limit and a survivor that ``dv/mutants_waived.txt`` does not
settle fail the target. CI runs the units of ``dv/mutant_units.txt``.

``scripts/mutants.py draw UNIT TEST`` draws a unit's lines from a fixed
random stream, half from control logic and half from data, and applies the
first operator of a fixed list that fits the line. Assertions and
simulation-only code are never drawn. Rows are only added, and a row leaves
only when it no longer builds or its line is gone. M11 (ingress) and M31
(pool_cmd) left because their lines moved into ``bzt_queued_bank``, and
their replacements M41 and M42 were drawn from that module. M41 is caught
only with the ingress test's payload buffer at eight tenants, by the bank's
assertion ``WriteInOrder``.

.. list-table:: Rows of ``dv/mutants.tsv``
   :header-rows: 1

   * - Block
     - Rows
     - Units, each run against its unit test
   * - cache
     - 30: M01 to M10, M12 to M30, M41
     - csr, keyhash, axim, sketch, ingress, egress, gradacc, dataarr,
       tagpipe, mshr, wbuf, maint
   * - pooling engine
     - 10: M32 to M40, M42, six control and four data
     - two each for cmd, issue, rob and mac, one each for csr and out
   * - Adagrad engine
     - 12: M43 to M54, one control and one data per unit
     - rate, state, intake, lanes (both rows in norm), issue (both in issue)
       and csr (M54 in the shared ``bzt_apb_port.sv``)

In the release 1.1 CI run (commit 01a3de9) ``make mutants`` caught 50 of the
51 faults, and M16 (gradacc) is proved equivalent by
``scripts/mutant_equiv.sh M16``: the shift count is 5 bits wide, so a cast to
7 or 9 bits keeps its value. That run held 51 rows, and the table now holds
52.

Continuous integration
----------------------

CI runs ``.ci/run`` on the submitting machine (2 or 8 cores), which must end
within two hours. The script installs the Debian packages it misses, creates
a virtual environment with NumPy and ml-dtypes, because the system Python may
refuse installs, and runs with an empty or unwritable home folder. The checks
run one after the other, each printing its wall and CPU time::

    make lint test elab cases mutants formal coverage

The targets take their parallel jobs from ``nproc``. ``make test`` leaves
the runs of ``dv/coverage_runs.txt`` to ``make coverage``, so no seed runs
twice, and every other seed runs at its full length. No seed was moved out of CI, and
there is no ``make regress`` target.

For release 1.2, ``.ci/run`` ran from a clean clone of commit 3033fd5 with
an empty home folder on two otherwise idle cores (``taskset -c 0,1``),
while the other cores held the layout runs of the pooling tops for its first
30 minutes and were idle after. It passed in 86 minutes, over the 75 minutes
set for two cores and within CI's limit. Every check passed: 389 runs of
``make test``, 52 deliberate faults (51 killed, M16 proved equivalent), 23
formal jobs and 13 coverage runs. Later commits change only documents.

.. list-table:: ``.ci/run`` on 2 cores, commit 3033fd5 (CPU is user plus system)
   :header-rows: 1

   * - Check
     - Wall
     - CPU
   * - ``lint``
     - 51 s
     - 51 s
   * - ``test``
     - 2,653 s (389 runs)
     - 5,281 s
   * - ``elab``
     - 5 s
     - 4 s
   * - ``cases``
     - 21 s
     - 21 s
   * - ``mutants``
     - 114 s (52 faults)
     - 224 s
   * - ``formal``
     - 1,046 s (23 jobs)
     - 2,078 s
   * - ``coverage``
     - 1,265 s (5 builds, 13 runs)
     - 2,354 s
   * - total, with installs
     - 5,171 s (86 minutes)
     - about 10,030 s

Two attempts cut the time from 92 minutes on commit 01a3de9. The first
shares a compile among the seeds of a unit test, starts the longest runs
first and builds the short coverage harnesses at ``-O0`` (section Running
the tests and section Coverage). The second checks the tag and write-back
rules in simulation only where their state changed (section Assertions and
bound rules). The rules bound into the cache's harness still take most of
the CPU time of ``make test``. ``mshr:check`` holds one core for about ten
minutes of ``make formal``, because the three MSHR rules with update traffic
have no unbounded proof (section Formal checks).

Limits
------

These cases are not tested or not proved:

* Data errors are injected only into the flop models of the cache's data
  RAMs and the Adagrad store (and the state proof's store model), never with
  RAM macros or into tags, fill buffers or write-back data.
* The Adagrad model takes a response before any row request as a stray,
  which the specification does not, so that race is left to
  ``ada_rsp_stray`` and ``ada_issue``.
* Implementation review findings 17, 18, C1 and C2 are passed by sweeps of
  two to eight cycles or by chance, and C8 (a pause in response credits
  under an all-hit stream) is not tested.
* ``tb_stress`` checks ``HITS`` and ``MISSES`` only against their bounds and
  ``WB_BYTES`` only as a sum, and the isolation tests check them exactly
  only on directed sequences.
* No counter is taken to its wrap (2\ :sup:`32` events), and the engines'
  ``ERR_COUNT``, ``ECC_CORRECTED`` and 32-bit counters never saturate.
* Aging is not checked with a sweep still running at the next window.
* A lookup answered from the write-back buffer before its write started is
  not reached.
* A tenant's write-back entries and a hit's reserved MSHR are not visible
  at the ports, and the entries' bound with AW held off is loose by two.
* ``STALLS`` is checked exactly only for a held payload, not for
  response-row or MSHR caps.
* No latency is bounded beside another tenant's data array operation,
  updates of the quiet tenant, a maintenance walk, other weights above 1 or
  another tenant's waiting writes (the AR term with writes waiting is
  checked by ``axim``), and no memory holding every burst open is run.

The limits of the proofs are given in section Formal checks.
