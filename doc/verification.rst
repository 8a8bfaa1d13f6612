Verification
============

Each block is verified at its top level by a module-based SystemVerilog
testbench. The testbench drives the ports of the top through bus-functional
models and checks every response, every request the block passes on and the
final memory image against a transaction-level reference model. The models
and the tests are written from the interface specifications alone. Expected
values come from the models, from C routines called over DPI, or from case
files that NumPy and ml_dtypes write from fixed seeds, never from the design.
Only the hardest units have a testbench of their own. Every test runs with
assertions on, from a random register state of the block, and prints
``tb_<name>: PASS`` only when every check passed and every accepted request
was answered.

Testbench
---------

A test is a small top module (``tb_<name>``) that instantiates its harness
as ``tb`` and runs its sequence with the harness tasks. The file list chooses
the top and its size. When a file list defines ``BZT_SHARED_HARNESS``, the
harness macro of the tests is empty and a generated top beside them holds one
harness, which each test reaches upwards as ``tb``. Every test then waits in
``tb.start()`` unless the plusarg ``+test=tb_<name>`` names it, so one build
runs every test of its file list (section Coverage).

``dv/run_tests.py`` keeps the harnesses in its table ``HARNESSES``. Test
runs, coverage builds and the random start state all read the harness from
it.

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
   * - ``tb_pool_sys`` (``dv/pool/sys/tb_pool_sys.sv``), inside each test
     - pooling engine driving the cache
     - ``BZT_POOL_SYS_INFER``
     - none
     - none
   * - ``tb_ada_top`` (``dv/ada/tb/tb_ada_top.sv``)
     - ``bzt_ada_top``
     - none (one top)
     - ``dv/ada/tb/bzt_ada_cover.sv``
     - ``ada_harness_*``
   * - ``tb_ada_sys`` (``dv/ada/sys/tb_ada_sys.sv``), inside each test
     - pooling engine, Adagrad engine and cache in a chain
     - none
     - none
     - none
   * - ``dv/pool/review/pool_review_env.svh``, included by each review test
     - pooling engine
     - ``POOL_INFER``
     - none
     - none

Cache
~~~~~

``tb_top`` instantiates the block, the memory model, one host model per
tenant and an APB master. Tests instantiate it through the macro
``BZT_HARNESS``. ``BZT_INFER`` selects the inference top and ``BZT_LAYOUT``
the layout size, each set by a file list. The port connections of both tops,
the memory model, the host port and the APB master are macros in
``dv/tb/bzt_tb_ports.svh``, which the other harnesses reuse.

.. list-table:: Cache testbench components
   :header-rows: 1

   * - File
     - Component
     - Behaviour and checks
   * - ``dv/tb/bzt_axi_mem.sv``
     - AXI4 memory
     - Sparse image of 64-byte lines, whose unwritten lines hold a fixed
       function of the address. Fixed or random read and write latency (80 to
       400 cycles by default), R beats of different IDs interleaved, B out of
       order, up to 64 reads and 64 writes outstanding, random AR, AW and W
       ready, and SLVERR or DECERR by address range or once at an address.
       It checks the burst fields, ID reuse, WLAST and strobes, that RREADY
       and BREADY are high from the second cycle out of reset, that no AR
       overlaps a write awaiting B, and that no AW overlaps a read in flight
       or a write awaiting B
   * - ``dv/tb/bzt_host.sv``, ``dv/tb/bzt_host_port.sv``
     - hosts and port
     - One host per tenant holds 16 request and 8 payload credits, sends
       requests and payloads in order, grants response credits at a random
       rate, can hold each payload back by a random number of cycles and can
       start a payload before its request. The port picks one request and
       one payload beat a cycle among the tenants, drives a random
       ``rsp_tready_i`` and assembles responses. It checks that no response
       starts without a credit, that credits never exceed their depth, that
       a response is never interleaved and that a beat is held until taken
   * - ``dv/tb/bzt_apb.sv``
     - APB4 master
     - Write, read, and write expecting ``PSLVERR``, with helpers for
       descriptors, way masks, weights, counters and maintenance. A transfer
       cut short by a reset is dropped with ``abort``
   * - ``dv/tb/bzt_data_backdoor.svh``
     - data array backdoor
     - Tasks that find the way holding a row by its value and flip chosen
       bits of one 72-bit word in the storage of the data RAM's simulation
       model (Microarchitecture, section RAMs). A build with RAM macros
       stops the test
   * - ``dv/tb/bzt_tenant_monitor.sv``
     - tenant monitor
     - Keeps per tenant the reads outstanding on AR, the read bytes, the
       response rows held and the latency of each response to its first
       beat. A response is a miss when an AR of its row follows the request,
       and its latency less the memory time (AR handshake to last R beat) is
       what the block adds
   * - ``dv/tb/bzt_stub_train.sv``
     - uncached stand-in
     - A behavioural training top that serves each request straight from
       memory, for the harness self-tests

The memory model has three read behaviours that are off unless a plusarg
sets them, so every other run draws the same random stream. It prints at the
end how many pauses, set-aside bursts and deferred bursts it made.

.. list-table:: Read behaviours of the memory model
   :header-rows: 1

   * - Plusarg
     - Behaviour
   * - ``+axi_r_pause=P``
     - after P percent of the beats that are not last in their burst,
       ``m_axi_rvalid_i`` stays low for 1 to ``+axi_r_pause_max`` cycles
       (default 32)
   * - ``+axi_r_step=P``
     - after P percent of such beats the burst is set aside for 1 to
       ``+axi_r_step_max`` cycles (default 64) while due beats of other IDs
       go first
   * - ``+axi_r_defer=P``
     - P percent of the bursts get 1 to ``+axi_r_defer_max`` cycles (default
       200) more latency at their AR, and every burst is sent whole, so later
       bursts overtake the deferred ones

The reference model (``dv/model/bzt_ref_pkg.sv``) keeps every row's value in
acceptance order, read from the memory model when the row is first used. It
predicts the status and data of every response (DECERR from the
descriptors, POISON for the keys that the test marks) and checks that each
accepted request gets exactly one response with its tag, opcode, length,
status and data, and that a tenant's responses to one row come in acceptance
order. It also keeps, since the last reset, the requests each tenant had
answered with and without DECERR, the rows answered OKAY, the values of each
row since a maintenance command was written and, for rows whose writes to HBM
fail, the values the row can hold. FP32 and BF16 arithmetic runs in
``dv/model/bzt_ref_fp.c`` over DPI, rounded to nearest even, with
subnormals kept and canonical NaNs. The same file holds the FP32 multiply,
the rounding to BF16, and the square root, divide and scaling of the Adagrad
engine.

The sketch predictor (``dv/model/bzt_sketch_ref_pkg.sv``) holds the four
sketch rows of the Interface specification (section Admission and
replacement), each tenant's region, the H3 matrices of ``bzt_pkg``,
conservative update on lookups, the estimates read by updates and victims,
and halving at the end of each aging window. A lookup that completes a
window returns its estimate halved, because a miss compares it with its
victim's on the halved scale. The predictor halves a region at once, so it
holds only while the tenant's previous sweep has finished.

The harness checks that every ready, valid and credit output is low while
``rst_ni`` is low, and stops a test with an error when its cycle watchdog
expires. The model prints at the end of every test the requests answered by
opcode and status and the number of per-row order checks made. A test starts
with the task ``setup``, which resets the block, sets the default hosts and
gives each tenant one table. Shared steps are harness tasks, so a change of
timing is made in one place: ``drain`` (every request answered, then 300
cycles for retirements and writes), ``read_counter`` and ``expect_delta``,
``sum_counter``, ``clear_counters``, ``set_way_masks``, ``fixed_memory``,
``fill_every_way`` (a dirty row in every way) and ``key_of``.

Two includes hold processes of a test module: the count of AW handshakes per
row (``dv/tb/bzt_aw_count.svh``) and the start-up and counting of the two
miss bandwidth tests with dirty victims (``dv/tb/bzt_miss_stream.svh``). They
stand where the tests had them, because the random streams of a module's
processes depend on their order.

The hosts follow the credit rules of the Interface specification. A response
credit granted in the cycle in which a response starts counts for it, and
``pay_tready_o`` may be low in the first cycle after reset.

Pooling engine
~~~~~~~~~~~~~~

``tb_pool_top`` instantiates ``bzt_pool_train_top``, or ``bzt_pool_infer_top``
where the file list defines ``BZT_POOL_INFER``, with the row-server model,
the index and gradient stream drivers, an APB master and the engine's
reference model (``dv/pool/model/bzt_pool_ref_pkg.sv``). Its file lists are
``dv/pool/tb/train.f``, ``train_layout.f``, ``infer.f`` and
``infer_layout.f``. The row server is connected by the cache's host port
macros and the APB master by the cache's APB macro, which takes a prefix for
the engine's register signals in ``tb_pool_sys``. Each harness connects the
engine's request ready itself, because the cache has none and
``tb_pool_sys`` holds it high.

The row server (``dv/pool/tb/bzt_pool_server.sv``) has fixed or random
latency and answers in completion order with the order of each row kept. It
gives POISON by row, DECERR by table or at random, and status 3 in place of
DECERR on every other such request, returns credits after a random delay,
and drives random readies on requests and payloads. It can also place beats
on the response port that answer no request, each held until taken or
offered for one cycle only, between its responses or in the first cycle after
reset.

The engine's arithmetic comes from ``dv/model/bzt_ref_fp.c``. The unit tests
compare that routine, operand by operand, with the independent paths of
``dv/pool/model/bzt_pool_ref_fp.c``: the product taken exactly in double and
rounded once, the product in integers alone, and the rounding to BF16 by the
distances to both neighbours. That file also classifies the operands that the
tests count (ties, subnormal and overflowing products) and checks the host's
rounding mode.

The review tests (``tb_pool_review_*``) include
``dv/pool/review/pool_review_env.svh``, which holds the engine inside each
test module, selected by ``POOL_INFER``. They are tops of their own and share
no build.

Adagrad engine
~~~~~~~~~~~~~~

``tb_ada_top`` instantiates ``bzt_ada_top`` with a host model on the host
ports, the pooling tests' row server on the row ports, the cache's APB master
and the engine's reference model. Tests instantiate it through the macro
``BZT_ADA_HARNESS``. ``dv/ada/tb/train.f`` builds the full size and
``dv/ada/tb/layout.f`` the layout size of four tenants and 1,024 state words.

.. list-table:: Adagrad engine testbench components
   :header-rows: 1

   * - File
     - Behaviour
   * - ``dv/ada/tb/bzt_ada_host.sv``
     - the cache's host for the engine's tenant. It presents each request
       for one cycle within 16 request credits, one a cycle at full rate,
       with tags distinct among its outstanding requests, and each payload
       row within 8 payload credits, after its request or up to
       ``payload_ahead`` rows ahead of it. It grants response credits up to a
       limit and drives the response ready at random rates. A test can queue
       requests and payloads of another tenant or beyond the credits, and
       present a request or a first beat in a chosen cycle. It checks that
       each response was paid with a credit, names an outstanding tag with
       its opcode and length, and overtakes no earlier request of its row
   * - ``dv/pool/tb/bzt_pool_server.sv``
     - the row server, which also checks the row-side request and payload
       credits and that no payload starts before its request
   * - ``dv/ada/tb/bzt_ada_backdoor.sv``
     - bound into ``bzt_ada_state``. Reads and writes a state word with its
       check bits in the flop store of the RAM wrapper, and stops a test
       whose store is built from macros
   * - ``dv/ada/model/bzt_ada_ref_pkg.sv``
     - the reference model ``bzt_ada_ref_model``

The reference model keeps the registers as software wrote them, the state
store, the requests taken and not yet admitted, the payload rows held, and
what the engine owes downstream and upstream. Every state word is unknown
after ``reset()`` until an ``INIT`` or ``WRITE`` writes it. At each admission
the model takes the settings then in force, steps the state word of a
stepped update, and queues the forwarded request with its payload, or the
engine's own DECERR or POISON response. It checks every forwarded request and
its order, every payload beat bit for bit, the row server's beats passed
upstream unchanged, and each own response after every response owed to an
earlier forwarded request and before any later request is sent. It accepts
a ``READ`` that returns the word after any prefix of its updates, and counts
a stepped update of a word that is still unknown as a mismatch, because the
specification leaves its outcome open. It keeps no time, so it does not
predict ``STALLS`` nor which event the log keeps when several come in one
cycle. Mismatches are counted in ``errors`` and the first 40 are reported.

A test reports each port event to the model (``take_request``, ``admit``,
``write_register``, ``row_response_beat`` and the like) in the cycle it
happened, in this order within a cycle: admissions (each a pulse of
``host_req_credit_o``), a register write in its access cycle, the requests
and payload beats taken in the cycle before, then the row and host beats,
and last the credit pulses that the engine receives. The order follows the
engine, which counts its intake and payload rows in the cycle after the
handshake and its credits in the next cycle. The harness itself
checks that:

* every valid, ready and credit output, ``pready_o`` and ``irq_o`` are low
  in reset from the first clock edge after reset asserts, the host readies
  and ``row_rsp_tready_o`` are low in the first cycle after reset and high
  from the second, and no output is unknown,
* a row request, a row payload beat and a host response beat stay unchanged
  until taken,
* ``row_rsp_credit_o`` pulses in exactly the cycle after each row request
  handshake, credit outputs pulse at the engine's tenant only, a payload
  credit pulses with the request credit of each update and never alone, and
  a request credit comes no earlier than three cycles after the request was
  presented,
* beat 0 of a row payload leaves after the cycle in which its update
  request was taken,
* no update of an Adagrad table is admitted before a ``STATE_STATUS`` read
  has shown that the ``INIT`` or ``WRITE`` in progress ended, and no command
  is busy past n + 40 cycles for an ``INIT`` of n words, 41 for a ``WRITE``
  and 8 for a ``READ``.

The harness learns that a command ended from the first ``STATE_STATUS`` read
that shows it idle, or from the first update of an Adagrad table admitted
after it. ``tb.corrupt_word()`` flips one or two bits of a word through the
backdoor and tells the model. A test flips a word only while it holds no
fault, no update has stepped it for 100 cycles and no command is busy, so the
next update is the first to read it. ``tb.check_registers()`` compares
``STATUS``, every counter but ``STALLS``, ``ECC_CORRECTED``, ``ERR_COUNT``,
``IRQ_STATUS``, ``irq_o`` and the error log with the model at a quiet point.
Where the model counted several events since the log was cleared, the log
must hold one of them with ``overflow`` set.

Random initial state
~~~~~~~~~~~~~~~~~~~~

Every test whose harness holds a block starts the block from a random
two-state register state drawn from the test's seed: the cache in ``tb_top``
(full size, layout size and inference), the pooling engine in ``tb_pool_top``
and in its review tests, the cache in ``tb_pool_sys``, and the Adagrad engine
in ``tb_ada_top`` and ``tb_ada_sys``. ``dv/run_tests.py`` adds the simulator
options from ``SIM_RANDOM_STATE_OPT`` of the tool settings, with the seed and
the block's module filled in. The module is taken from the file list, and a
file list that names the harness without the module stops the run. Set
``SIM_RANDOM_STATE_OPT`` to an empty string to run from the simulator's
default state. The unit tests and the harness self-tests against the uncached
stand-in run without it. Under ``make verilate`` every register starts
random in any case.

Assertions and bound rules
~~~~~~~~~~~~~~~~~~~~~~~~~~

No test defines ``SYNTHESIS``, so every module's assertions are on in every
run. The rules of section Formal checks are written once, as checker modules
in ``dv/checkers/``, and bind files bind them to every instance of their
unit. The same checkers therefore run in the simulator and in the proofs.

.. list-table:: Checkers and where they run in the simulator
   :header-rows: 1

   * - Checkers
     - Bound in
   * - tagpipe, mshr and wbuf rules
     - the unit tests ``tb_tagpipe``, ``tb_mshr``, ``tb_wbuf`` and their
       variants, and every top-level test of the cache
   * - reorder ring (``bzt_pool_rob_rules``)
     - the rob and lane chain unit tests, the review tests, the engine
       tests, the measurements and ``pool_sys_*``
   * - gradient buffer (``bzt_pool_grad_rules``)
     - the cmd unit tests and the same tests on the training top. The
       inference top has no gradient buffer, so its lists bind the ring's
       rules alone
   * - state step (``bzt_ada_state_rules``) and response credits
       (``bzt_ada_credit_rules``), listed in ``dv/checkers/ada.f``
     - the state files in ``ada_state``, ``ada_state_macros`` and
       ``ada_state_full``, the credit files in ``ada_issue``, and both in
       every test of the engine's RTL top: ``ada_smoke`` and
       ``ada_smoke_full`` (``dv/ada/tb/smoke.f``), every test of
       ``tb_ada_top`` (``dv/ada/tb/bench.f``), and ``ada_sys`` and
       ``ada_sys_full`` (``dv/ada/sys/files.f``)

The checkers compare keys only in the cycles where they can change, which
keeps the simulator fast. The proof harnesses bind them with ``FullCheck``
set, so that every key rule is evaluated in every cycle.

In the simulator the retirement bounds take the parameters ``EnvLatency``
(L), ``EnvStall`` (K) and ``RetireBound``. The bind files leave L at zero,
which selects the loose limit ``HeldLimit`` of 50,000 cycles, because no
simulation environment meets the bound's assumptions (section Retirement
bounds). The bound itself is checked only by the proofs.

The ring and buffer checkers compare 512 data bits in the simulator and two
in the proofs (``DataCheckW``). The state checker lets a clean word read
from the store come back uncorrectable when no earlier update of the word
writes at or after the read (``StoreFaults``), because the tests flip bits
through the backdoor where the checker cannot see them. The proof binds it
with ``StoreFaults`` at 0. The unit test ``tb_tagpipe`` places keys in sets
of its own choice, so its file list defines ``BZT_TAGPIPE_FREE_SETS`` and the
two hashed-set invariants are off in that test only. The gate-level lists
bind no checker, because the netlist has no units to bind to.

Generated inputs
~~~~~~~~~~~~~~~~

The files in ``dv/tests/cases/`` are written from fixed seeds with NumPy and
ml_dtypes by ``dv/gen/gen_traces.py`` (the cache's), ``dv/pool/gen/`` (the
pooling engine's ``pool_*``) and ``dv/ada/gen/`` (``ada/*``), and each names
its generator in its first lines. Run a generator
from the repository root, for example ``python3 dv/gen/gen_traces.py``.
``make cases`` runs every generator into the build folder and compares what
they write with ``dv/tests/cases/``.

.. list-table:: Generated files
   :header-rows: 1

   * - File
     - Contents
   * - ``fp_vectors.hex``
     - FP32 and BF16 addition vectors (specials, subnormals, exact ties)
       with the NumPy float32 and ml_dtypes bfloat16 sums
   * - ``pay_fp32.hex``, ``pay_bf16.hex``
     - 32 update payload rows in each format
   * - ``zipf_trace.hex``, ``zipf_image.hex``
     - 3,000 requests with Zipf rows (exponent 1.2) over an FP32 table of
       4,096 rows, 15 percent updates, and the image of every updated row
       after accumulation in trace order
   * - ``scan_trace.hex``, ``scan_image.hex``
     - 1,600 requests scanning 768 rows of a BF16 table with a hot set of 16
       rows that takes every update, and its image
   * - ``pool_mul.txt``
     - 1,241 FP32 products: every pair of 27 special values, 64 halfway
       cases, 192 that underflow or overflow and 256 random pairs
   * - ``pool_narrow.txt``
     - 263 roundings of FP32 to BF16: the special values, 96 ties, 12 values
       each near overflow, among the subnormals and among the NaNs, and 128
       random values
   * - ``pool_fwd.txt``
     - 62 forward bags in FP32 and BF16 with weights, rows and pooled row:
       special values and weights, cancellation, opposite infinities,
       subnormals, ties, overflow, and random bags of 1 to 64 entries
   * - ``pool_bwd.txt``
     - 52 backward payloads, each a weight and a gradient row with the
       payload row that results
   * - ``pool_sys_train.txt``, ``pool_sys_infer.txt``
     - bag traces with Zipf rows (exponent 1.1) over three tables of tenant
       2, with every gradient row, pooled row and updated row: 320 bags (128
       backward, 8,316 entries, 774 rows updated) for training and 240
       forward bags (5,649 entries) for inference
   * - ``ada/ada_rate.txt``
     - 2,624 factors with the square root and divisor: every special m with
       seven values of eps, every pair of 20 specials of lr and eps at
       m = +0, exact roots and quotients, quotients that tie below the
       normal range, and 1,800 random operands
   * - ``ada/ada_steps.txt``
     - 68 stepped updates, half in each format, with every intermediate
       value (squares, each level of the sum, G, m, root, divisor, k,
       products, payload), including zeros, subnormals, infinities, NaN,
       overflowing squares or sums, m reaching infinity, NaN and negative m,
       a zero divisor, lr zero and payloads that overflow BF16
   * - ``ada/ada_seq.txt``
     - three request sequences at 1,024 state words with 64 lookups and 129
       stepped, 46 raw, 61 out-of-range and 7 poisoned updates, shared
       words, settings, ``INIT`` and ``WRITE`` between requests and words
       made uncorrectable or given one bit in error, with every word's final
       value and the count of corrected words
   * - ``ada/ada_zipf_rows.txt``
     - 20,000 rows from a Zipf law of exponent 1.2 over 4,096 rows, half in
       each of two tables, mapped by a fixed permutation. It names 2,602
       rows, and the two hottest take 2,164 and 2,163 updates
   * - ``ada/ada_sys.txt``
     - the trace of ``tb_ada_sys`` with every expected value (section
       Adagrad engine system test)

The Adagrad generators perform row-wise Adagrad in NumPy float32 step by
step, with the pairwise sum written out level by level, ml_dtypes for BF16
and every NaN made canonical after each step. ``gen_ada_sys.py`` takes the
pooling engine's products and sums and the cache's accumulation from the
generators of those blocks.

Running the tests
~~~~~~~~~~~~~~~~~

``make test`` runs every entry of ``dv/tests.txt`` on its seeds and writes
one log per run under ``build/test``. ``make test TESTS='pool_*'`` runs the
entries that match. To run one test by hand, give its top, its file list and
the C model to the simulator, for example with ``SIM_CMD`` of the tool
settings::

    $(SIM_CMD) -f dv/tb/train.f dv/model/bzt_ref_fp.c --top tb_rows --seed 1

A failing seed repeats. ``make test`` starts one run a core (``TEST_JOBS``, from ``nproc``),
each on one thread (``SIM_RUN_OPT``), and prints each run as it ends with its
wall and CPU time. Every run compiles its own design, because the simulator
shares a compile only between runs that load no C code. The times go to ``build/test/times.txt``, and the next run starts
its longest runs first by it. Without the file, as in CI, the stress runs
start first and the unit tests last. A run that has not ended after 1,800 s
of wall time (``--timeout``) is stopped and fails. That limit only catches a
stuck process, and the testbench's cycle watchdog is what decides that a test
hangs.

A failing run fails ``make test`` unless its entry is in
``dv/known_failures.txt``, which lists the two entries of one test:

.. list-table:: Known failures
   :header-rows: 1

   * - Entry
     - Reason
   * - ``pool_first_cycle_own_credit``,
       ``pool_first_cycle_own_credit_infer``
     - a pulse on the engine's own tenant bit of ``req_credit_i`` (and of
       ``pay_credit_i`` on the training top) in the first cycle after reset
       returns credits that were never spent, which the Pooling engine
       interface specification (sections Reset and Errors) makes a
       row-server error. The counts stay at their start values and the
       assertions ``ReqCreditNotSurplus`` and ``PayCreditNotSurplus`` fire,
       as specified, so the runs fail by design of their stimulus

Tests
-----

The table lists every entry of ``dv/tests.txt`` in its order, with its seeds
in parentheses, grouped where entries run one test module in one harness.
Entries whose name ends in ``_layout`` run at the layout size (four tenants,
32 sets, 16 MSHRs for the cache) and those ending in ``_infer`` on the
inference top. Every harness test compares every response with its reference
model, and every cache test that writes ends with a flush and compares the
memory image with the model. The table gives the stimulus and the checks
beyond these.

.. list-table:: Tests of ``dv/tests.txt``
   :header-rows: 1
   :widths: 24 76

   * - Entries (seeds)
     - Stimulus and checks
   * - ``ram_sp`` (1, 2)
     - single-port RAM wrapper. Read data shows only in the cycle after a
       read, as the macros do
   * - ``reg_slice`` (1, 2, 3)
     - register slice at random valid and ready rates: order, no loss or
       duplication, a stable stalled output and one transfer a cycle
   * - ``quota`` (1, 2, 3)
     - quota module against its rule: a take is allowed below the minimum,
       or below the cap with a spare entry
   * - ``gradacc`` (1, 2, 3)
     - gradient accumulator against a C reference (``gradacc_ref.c``)
   * - ``csr`` (1, 2, 3), ``csr_layout`` (1, 2)
     - register file with the register header read over DPI
       (``regs_dpi.c``), at full and layout size
   * - ``keyhash`` (1, 2, 3), ``keyhash_layout`` (1, 2)
     - key hash unit at full and layout size
   * - ``axim`` (1, 2, 3)
     - AXI manager, training and inference builds. DRR picks at weights
       4:2:1:1 with writes waiting for tenants 0 and 3, checked against the
       AR term of the isolation bound
   * - ``sketch`` (1, 2, 3, 4)
     - sketch unit against reference counters of the four rows and the
       expected admissions
   * - ``ingress`` (1, 2, 3)
     - ingress against a model of its port rules, with the payload buffer
       also run at eight tenants. Five tenants send beat 0 while one
       tenant's two rows move back to back, which fills both places of bank
       0's queue, and the test requires that this case is reached
   * - ``egress`` (1, 2, 3, 5, 7)
     - egress against a model of every response row
   * - ``dataarr`` (1, 2, 3)
     - data array with its bank scheduler and SECDED
   * - ``secded`` (1, 2)
     - every data word clean, under every single flip and under double
       flips, and columns distinct and of odd weight
   * - ``axi_mem_self`` (1, 2)
     - the memory model against a simple manager with its own shadow image,
       with the default memory and each read behaviour, checking every beat
       and the image in each phase
   * - ``ref_fp_self`` (1)
     - ``bzt_ref_fp.c`` against ``fp_vectors.hex``, its products and BF16
       roundings against the pooling case files, and the Adagrad functions
       on 116 cases worked out from their bit patterns
   * - ``tagpipe`` (1, 2, 3), ``tagpipe_infer`` (1, 2)
     - tag pipeline, both builds, with the tagpipe rules bound
   * - ``mshr`` (1, 2, 3), ``mshr_infer`` (1, 2)
     - MSHR unit, both builds, with ready dropped at random, errors, R beats
       out of order 3 to 40 cycles apart and poisoned forwards
   * - ``harness_rows`` (1, 2), ``harness_trace`` (1)
     - ``tb_rows`` and ``tb_trace`` against the uncached stand-in
       (``dv/tb/stub.f``), a self-test of the harness
   * - ``maint`` (1, 2, 3)
     - maintenance unit against a reference model, both builds
   * - ``wbuf`` (1, 2, 3), ``wbuf_full`` (1, 2)
     - write-back buffer at the proof size and at full size, including the
       mark and lift of the poison store. A sent entry whose key is probed
       in every slot must be released within 12 cycles of its last W beat
   * - ``top_rows`` (1, 2), ``top_rows_layout`` (1)
     - lookup and update hits and misses in FP32 and BF16, payloads with
       infinities, NaNs and subnormals, back-to-back requests merging into
       a pending miss, then 3,000 random requests from four tenants with
       random backpressure, a flush of everything and more traffic
   * - ``top_review_rmw`` (1, 2)
     - update then lookup of a resident row in consecutive slots, and a
       random mix of 60 percent updates over six rows per table
   * - ``top_review_wbread`` (1, 2)
     - a dirty row evicted by a one-way mask, looked up from the write-back
       buffer, dropped, and looked up again while its write awaits a B held
       300 to 400 cycles. No AR overlaps the write
   * - ``top_review_fillbuf`` (1, 2)
     - 600 update misses, each followed by an update, a lookup and an
       update of the row back to back, over four tenants with interleaved R.
       ``RREADY`` never low
   * - ``top_maint`` (1, 2), ``top_maint_layout`` (1)
     - random traffic with 60 to 70 percent updates, a flush of everything,
       an invalidate of everything, and a flush under traffic. The image
       after each command, and rows read back after the invalidate
   * - ``top_decerr`` (1, 2)
     - lookups and updates to a disabled table, another tenant's table, one
       row past the row count and the largest row index, then the tables
       enabled and disabled again. ``DECERRS`` of the tenant
   * - ``top_reset`` (1, 2), ``top_reset_layout`` (1)
     - reset asserted between clock edges in mid-traffic, three times, with
       a request presented through reset so that it is taken in the first
       cycle after it. Outputs low in reset, and that request answered
       DECERR because the descriptors are reset
   * - ``top_trace`` (1, 2), ``top_trace_layout`` (1)
     - the Zipf trace on tenant 0 and the scan trace on tenant 1 with
       disjoint way masks and random backpressure. The image equals the
       NumPy image bit for bit, and rows never updated keep their contents
   * - ``perf_hit`` (1)
     - 16 lone lookups of resident rows, then 20,000 lookups of 64 resident
       rows. ``MEASURE hit_latency_cycles`` and ``hit_port_utilisation``
   * - ``perf_miss`` (1)
     - 6,000 lookups of distinct rows over every tenant at a fixed 150-cycle
       memory. ``MEASURE miss_read_bandwidth``
   * - ``perf_shares`` (1)
     - four tenants at weights 4:2:1:1 looking up distinct rows at a
       150-cycle memory, read bytes over 100,000 cycles.
       ``MEASURE share_tenant<t>``, each within 5 percent of its share
   * - ``infer_lookup`` (1, 2), ``infer_lookup_layout`` (1)
     - inference top: miss, merge and hit on every tenant, decode errors,
       and 4,000 random lookups with a failing row and backpressure
   * - ``top_review_victim`` (1, 2)
     - an update and lookups of a reserved victim, swept across the cycles
       around its MSHR's retirement (one way in the mask, memory latency
       100)
   * - ``top_fill_error`` (1, 2)
     - SLVERR on every fill of ten rows, one SLVERR or DECERR fill with
       merged lookups and updates, and an error on B during a table flush
       followed by ``POISON_CLEAR``. ``ERR_STATUS`` and ``ERR_ROW`` for both
       errors, and the test waits for ``MAINT_DONE`` after the clear
   * - ``top_model_cases`` (1, 2)
     - the protocol models' cases that the ports can reach: a rejected
       update written back and looked up while B is held, the same with an
       error on B, a clear of a poisoned key with a clean copy resident,
       flush, update, flush and evict, and a second lookup swept around the
       first one's retirement, which must make one AR per fill
   * - ``perf_isolation`` (1)
     - a Zipf tenant (exponent 1.0 over 262,144 rows, ways 7:0) alone for
       131,072 lookups, then a scanning tenant on ways 15:8. Both age every
       8,192 lookups in sketch regions of their own, and each window holds
       32,768 lookups from equal slices of the distribution.
       ``MEASURE isolation_hit_rate_change`` between the window before the
       scan and the window with it, where the hit rate is the change of
       ``HITS`` over the lookups of the window, so merges count as misses
   * - ``perf_update_shares`` (1)
     - every way filled with dirty rows, then four tenants at 4:2:1:1
       sending update misses at a 150-cycle memory, read bytes over 100,000
       cycles. ``MEASURE update_share_tenant<t>``, each within 5 percent
   * - ``perf_update_miss`` (1)
     - every way filled with a dirty row, then 6,000 update misses of
       distinct rows over every tenant at a fixed 150-cycle memory. Each row
       is first looked up once with an empty way mask, so that its estimate
       beats a dirty victim's. ``MEASURE update_miss_read_bandwidth`` and
       ``update_miss_write_bandwidth``, one read and one write per miss,
       ``MISSES`` and ``WB_BYTES``
   * - ``top_poison_window`` (1, 2)
     - a key poisoned by a failed flush, then ``POISON_CLEAR`` of the table,
       and after its walk a dirty row evicted by a one-way mask with SLVERR
       on its B, once with a table clear and B after the done, once with a
       clear of all and B before it, each followed by a second clear. The
       earlier key reads HBM's copy after the first clear and the late key
       answers POISON until the second
   * - ``perf_writeback`` (1)
     - W held while a flush of everything fills the write-back buffer with
       16 dirty rows of eight tenants, then released, and then a flush of
       all 4,096 dirty rows at a 150-cycle memory.
       ``MEASURE writeback_w_use_backlog`` and ``writeback_w_use_flush``
       (W beats over the cycles from the first to the last), and no idle W
       cycle between the 16 queued writes
   * - ``iso_admission`` (1, 2), ``iso_admission_layout`` (1)
     - single tenants through a one-way mask, each request alone: a row
       looked up more often than its victim, a one-touch row, four updates
       then a lookup, and a lookup that ties. An aging window of 10 lookups
       over two windows, the second ending on a miss whose estimate and its
       victim's are both 3, so both 1 after the halving, which must be
       rejected while the next lookup (2 against 1) is admitted. A one-word
       region beside a tenant making 120 lookups. Then 16 hot rows in two
       ways of eight sets looked up six times alone and six times with a
       fresh one-touch row after each. Each step's change of ``HITS``,
       ``MISSES``, ``ADMITS`` and ``REJECTS`` equals the sketch predictor's
       and the decision worked out by hand, each hot phase adds 96 to
       ``HITS``, and the scan adds its rows to ``MISSES`` and ``REJECTS``
       only. ``MEASURE scan_hot_hit_rate_alone`` and ``scan_hot_hit_rate_with_scan``
   * - ``iso_quota`` (1, 2), ``iso_quota_layout`` (1)
     - a flooding tenant (MSHR minimum 4, cap 24) with an empty way mask
       looks up fresh rows at a 400-cycle memory while a quiet tenant
       (minimum 8) misses every 300 cycles. Then the flood's cap is raised
       to the pool, then the flood grants no response credit (response cap
       16), then AW is held off with the flood's write-back cap at 4 and the
       quiet tenant's minimum at 2. Limits in section Isolation bound
   * - ``iso_stall`` (1, 2), ``iso_stall_layout`` (1)
     - a first tenant streams 2,000 hits and then 16 misses, and the first
       and a second tenant stream 2,000 hits together, alone and while a
       third tenant stalls without response credits (48 lookups queued,
       response cap 16) and then on an update whose payload is held back. A
       flush of the stalled tenant and one of a running tenant are written
       in each stall, and the running tenant's must complete first.
       Limits in section Isolation bound
   * - ``iso_wbfull`` (1, 2), ``iso_wbfull_layout`` (1)
     - with AW held off, 24 update misses of a filler (write-back minimum
       1, every other tenant 0) fill the buffer. A lookup of another tenant
       whose victim is the filler's dirty row is sent twice, AW is released,
       and the row is looked up twice more. Both lookups with the buffer
       full miss, are admitted and are not placed, the fill does not wait,
       and after the drain the row is placed and hits. ``WB_BYTES`` adds 256
       per written row to the tenant whose miss caused it
   * - ``iso_counters`` (1, 2), ``iso_counters_layout`` (1)
     - an update whose payload arrives 500 cycles after it, two tenants'
       back-to-back hit streams, and 3,000 random hits, misses and decode
       errors while ``HITS``, ``MISSES`` and ``DECERRS`` are each cleared
       once and ``HITS`` is read 30 times. ``STALLS`` rises by the cycles
       from the request to the last payload beat, less one to plus four, and
       not for heads that only wait for a slot or lose the round robin.
       Reads under traffic never decrease, and a cleared counter ends
       between the events accepted after the clear and those not answered
       before it
   * - ``iso_reprogram`` (1, 2), ``iso_reprogram_layout`` (1)
     - four tenants missing at a 150-cycle memory, weights written as
       4:2:1:1 and then 1:1:4:2, each followed by 300 cycles to settle and
       100,000 cycles of measurement
       (``MEASURE reprogram_<first|second>_share_tenant<t>``, each within 5
       percent). Then every way of eight sets holds a dirty row of one
       tenant, whose mask shrinks to ways 7:0 under traffic while a second
       tenant takes ways 15:8. The second tenant places at least one row in
       the removed ways, and after nine rounds of the first tenant's lookups
       as many of those rows still hit
   * - ``top_data_errors`` (1, 2), ``top_data_errors_layout`` (1),
       ``infer_data_errors`` (1, 2)
     - bits flipped through the backdoor (``train_directed.f``,
       ``infer_directed.f``). One flipped bit in each beat under a lookup
       hit, a flush and an update hit. Two flipped bits in each beat under a
       lookup hit (response ready always and 40 percent of cycles), an
       update hit, a chain of three updates and a lookup in consecutive
       slots, a dirty victim's write-back, a flush, and a request of a dirty
       victim swept in 2-cycle steps across its eviction. Then one tenant's
       writes fail on B until its poison share is full and its table is
       poisoned, while another tenant updates, flushes and has its own write
       error. ``ECC_CORRECTED``, ``ERR_STATUS``, ``ERR_ROW``, ``ERR_COUNT``
       (exactly two for a write that finds the share full), ``IRQ_STATUS``
       and ``irq_o`` after each case, ``HITS``, ``MISSES`` and ``ADMITS``,
       no AW and no memory write of a row with an uncorrectable word, POISON
       until ``POISON_CLEAR`` and memory's copy after it. The inference top
       runs the lookup cases only
   * - ``top_corner_wb_update`` (1, 2), ``top_corner_wb_update_layout`` (1)
     - a dirty row evicted through a one-way mask, then an update of the row
       swept in 8-cycle steps from before the eviction to after its B (B
       latency 250 to 350 cycles), then lookups, then the same at random
       latencies. The row was written back
   * - ``top_corner_way_mask`` (1, 2), ``top_corner_way_mask_layout`` (1)
     - sixteen dirty rows fill one set, the mask shrinks to ways 3:0, new
       rows miss into the set, a flush, more updates, then a second tenant
       on ways 15:4 misses into the set. Through the backdoor, each dirty row
       in the lowest free way and every new row inside its mask. ``HITS``
       and ``MISSES`` for the rows in removed ways, which are written back by
       the flush and again on eviction
   * - ``top_corner_fill_merge`` (1, 2), ``top_corner_fill_merge_layout`` (1)
     - SLVERR or DECERR on the fill of ten groups of merged lookups and
       updates, a failed fill with a dirty victim, and a second lookup swept
       in 4-cycle steps across a failed fill. ``ERR_STATUS``, ``ERR_ROW`` and
       ``ERR_COUNT`` once per fill, ``MISSES`` one per group and again after
       the failure, the row neither placed nor written, the dirty victim
       still in way 0 and not written
   * - ``top_corner_flush_updates`` (1, 2),
       ``top_corner_flush_updates_layout`` (1)
     - updates and lookups to 24 rows in four sets with two allowed ways,
       and eight flushes and invalidates of the table written under the
       stream. At each completion every row in memory holds its value after
       all updates accepted before the command, or a later value
   * - ``sketch_sweep`` (1)
     - two counters of one sketch word loaded, the aging window completed
       by that counter or another, and one counter looked up again 4 to 24
       cycles later plus two cycles per word of the region, for every word
       of regions of 1, 4 and 16 words. Every counter read from the bank
       holds its halved value plus the later increment, and the test fails
       unless some sweep writes are dropped because the increment wrote the
       word first
   * - ``top_review_impl`` (1, 2), ``top_review_impl_layout`` (1)
     - hits and updates on flushed rows, then 400 dirty evictions through
       one way. A lookup that misses behind the second write of its key
       while the first write fails on B, and a lookup queued in each cycle
       from 15 before to 10 after the failing B of its key's write (POISON).
       Dirty evictions with AWREADY low for 100 cycles and WREADY high (W
       beats ahead of their AW). A flush of all written while a stalled
       tenant's flush waits (``PSLVERR`` and ``MAINT_STATUS.refused``)
   * - ``perf_mixed_miss`` (1, 2)
     - as ``perf_update_miss``, with lookups and updates taking turns.
       ``MEASURE mixed_miss_read_bandwidth`` and ``mixed_miss_write_bandwidth``,
       one read per miss and at least one write per update
   * - ``perf_merge_miss`` (1)
     - one tenant sends eight requests to each of 384 rows, updates and
       lookups taking turns, at a fixed 150-cycle memory, so every request
       after the first merges. The other tenants have no reserved response
       rows. ``MEASURE merge_cycles_per_waiter``,
       ``merge_last_r_to_last_response_cycles`` and ``merge_response_rate``
       (at most 0.25 by the slot), one read per row
   * - ``top_stress`` (1, 3, 4), ``top_stress_order`` (2),
       ``top_stress_layout`` (1, 3), ``top_stress_infer`` (1, 2),
       ``top_stress_error_count`` (14),
       ``top_stress_layout_error_count`` (2),
       ``top_stress_caps`` (1, 2), ``top_stress_caps_layout`` (1)
     - every feature at once (section Stress test). The ``_order`` and
       ``_error_count`` entries keep seeds that found faults, now fixed: a
       response to a row ahead of an earlier request of the row (seed 2,
       caught also by the assertion ``NoBeatBehindClosedKey``), and a fill
       cancelled by its key's failed write that logged an extra event. The
       ``_caps`` entries add ``+caps_above_pool``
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
     - ``tb_stress``, ``tb_iso_quota``, ``tb_iso_stall``, ``tb_iso_wbfull``,
       ``tb_iso_reprogram`` and ``tb_shares`` against the read behaviours of
       the memory model, at 20 percent (stress) or 30 percent. Each
       isolation test checks its bound against its own figures alone under
       the same memory. With deferral, ``tb_iso_quota`` and ``tb_iso_stall``
       space the quiet misses by the largest deferral so that the quiet
       tenant stays within its minimums. At the layout size the 16 MSHRs,
       not the port, limit the reads under these memories, so
       ``tb_iso_reprogram`` reports its shares there without a limit
   * - ``iso_hit_miss`` (1, 2), ``iso_hit_miss_layout`` (1, 2)
     - one tenant, each step drained: misses into free ways, hits, merges,
       update hits, DECERRs, a newcomer against a row looked up 16 times, a
       dirty row evicted with AW held off, a flush, and at an MSHR cap of 1 a
       failed write with an update and a lookup waiting (POISON, MSHR freed).
       ``HITS``, ``MISSES``, ``ADMITS``, ``REJECTS``, ``WB_BYTES`` and
       ``DECERRS`` change by exactly the counts of each step
   * - ``mshr_replay`` (1)
     - mshr's replay with a fill buffer that answers every read. Tenant 1's
       burst pauses for 64 cycles after beat 2 while four fills of tenant 0
       arrive back to back or interleaved, and each of tenant 0's lookups
       completes within 8 cycles of its last R beat with no buffer read.
       Egress refuses beats while three fills arrive, and each lookup reads
       exactly the beats it missed. A fill with an R error after two taken
       beats answers both waiters POISON. Ten lookups of tenant 1 on one
       MSHR and two of tenant 0 on another, tenant 0's fill 0 to 12 cycles
       after tenant 1's, and tenant 0's merged lookup waits at most 12
       cycles more than alone
   * - ``top_review_wbfwd_error`` (1, 2),
       ``top_review_wbfwd_error_layout`` (1)
     - two dirty rows evicted by a one-way mask with WREADY low, a row of
       another set whose beats fill the W queue and slice, then the row
       under test, whose beats stay in its entry. An update, a lookup, or
       both follow and are copied from the entry. W is released 8 to 56
       cycles after the request, and B returns SLVERR 1 or 21 cycles after
       the last W beat, with an MSHR cap of 1. The copied requests answered
       with the row, a ``WRITE`` error logged, POISON until a clear, a fresh
       miss answered. Every round must reach the case
       (``MEASURE wbfwd_error_copied_rounds``)
   * - ``top_credit_errors`` (1, 2), ``top_credit_errors_layout`` (1)
     - one tenant driven at the ports: a ninth payload while eight are
       held, a lookup while 16 updates wait for payloads, a request and a
       first payload beat in one cycle while both are full, at the layout
       size a request and a payload of tenant 4, and 300 response credits
       granted to an idle tenant. ``ERR_STATUS``, ``ERR_ROW``, ``ERR_COUNT``
       and ``irq_o`` for each case, ``NO_CREDIT`` logged over
       ``NO_PAY_CREDIT`` with overflow, one credit pulse per request and per
       payload, the dropped payload applied to no row, exactly 255 responses
       started
   * - ``top_reset_writes`` (1, 2), ``top_reset_writes_layout`` (1)
     - dirty rows of every tenant, then a flush of everything and misses of
       every tenant behind it at a B latency of 300 to 400, and a reset
       once at least four writes, one read and one response are
       outstanding, twice. ``MAINT_STATUS``, ``MAINT_DONE`` and
       ``IRQ_STATUS`` zero after reset, and the first request answered
       DECERR
   * - ``top_quota_caps`` (1, 2), ``top_quota_caps_layout`` (1)
     - a tenant with an MSHR cap of 2 missing beside another, then with a
       write-back cap of 1 and a one-way mask, clean misses evicting its
       dirty rows in six sets, at read latency 200 to 300 and B latency 300
       to 400. At most 2 reads of its table outstanding and 2 reached
   * - ``pool_csr`` (1, 2, 3), ``pool_csr_infer`` (1, 2)
     - pooling register file with the register header over DPI, the
       inference build at the layout size
   * - ``pool_cmd`` (1, 2, 3), ``pool_cmd_infer`` (1, 2)
     - intake, framing and, in training, the gradient buffer, with the entry
       packing of the header over DPI
   * - ``pool_issue`` (1, 2, 3), ``pool_issue_layout`` (1, 2),
       ``pool_issue_infer`` (1, 2)
     - issue at full size, layout size and in the inference build
   * - ``pool_scale`` (1, 2, 3)
     - backward payload scaling against both C paths
   * - ``pool_lanes`` (1, 2, 3)
     - the multiply and narrowing lanes against both C paths and cases
       worked by hand
   * - ``pool_out`` (1, 2, 3)
     - output unit against a model, with the bag counters
   * - ``pool_chain`` (1, 2, 3), ``pool_chain_layout`` (1, 2)
     - ring, accumulate and output together, with the ring's rules bound
   * - ``pool_mac`` (1, 2, 3)
     - the accumulate loop over bags of several value profiles
   * - ``pool_rob`` (1, 2, 3), ``pool_rob_layout`` (1, 2),
       ``pool_rob_ring4`` (1, 2), ``pool_rob_tenant_cut`` (1, 2),
       ``pool_rob_tenant_cut_layout`` (1)
     - reorder ring at full size, layout size and four slots
       (``POOL_ROB_SLOTS``), and with ``+tenant_cut`` a tenant change with a
       response under way
   * - ``pool_review_p1`` (1, 2), ``pool_review_p1_layout`` (1)
     - gradient rows before, between and after the entries of their bags
       (Design review, section Pooling engine, P1)
   * - ``pool_review_p2`` (1, 2), ``pool_review_p2_layout`` (1),
       ``pool_review_p2_infer`` (1, 2)
     - empty and refused entries, bag framing and gradient rows (P2)
   * - ``pool_review_p3`` (1, 2), ``pool_review_p3_layout`` (1),
       ``pool_review_p3_infer`` (1)
     - ``TENANT`` writes under traffic, refused and logged, and when idle
       (P3)
   * - ``pool_review_p4`` (1, 2), ``pool_review_p4_layout`` (1),
       ``pool_review_p4_infer`` (1)
     - engine and row server reset together in mid-traffic (P4)
   * - ``pool_review_p5`` (1, 2)
     - every pair of 22 special operands and 20,000 random pairs through
       the multiply lane, and special values through rounding, scale and
       mac, against a reference that makes every NaN canonical (P5)
   * - ``pool_review_p5_engine`` (1, 2),
       ``pool_review_p5_engine_layout`` (1),
       ``pool_review_p5_engine_infer`` (1)
     - 300 bags of both directions and formats carrying those values
       through the whole engine (P5)
   * - ``pool_ref_self`` (1)
     - every path of both C files against the NumPy and ml_dtypes case
       files, and the host arithmetic against the exact paths
   * - ``pool_rows`` (1, 2), ``pool_rows_layout`` (1),
       ``pool_rows_infer`` (1, 2)
     - registers after reset and accesses that must be refused, directed
       forward and backward bags, empty bags and refused entries
   * - ``pool_stress`` (1, 2, 3), ``pool_stress_layout`` (1),
       ``pool_stress_infer`` (1, 2)
     - random bags under backpressure and row errors, with format and
       tenant writes
   * - ``pool_reset`` (1, 2), ``pool_reset_infer`` (1)
     - the engine and the row server reset together in mid-traffic, over
       eight tables, four of them BF16
   * - ``pool_first_cycle`` (1, 2), ``pool_first_cycle_layout`` (1),
       ``pool_first_cycle_infer`` (1, 2),
       ``pool_first_cycle_own_credit`` (1, 2),
       ``pool_first_cycle_own_credit_infer`` (1)
     - 13 rounds (12 on the inference top), each a reset in mid-traffic
       with a response under way, a payload half sent, the output stopped
       for 3,000 cycles or a gradient row half taken, then in the first
       cycle after reset an APB access (``STATUS`` read, ``FORMAT_LO``,
       ``CTRL`` or ``TENANT`` write), an index entry, a gradient beat, a
       response beat (offered for one cycle, held, or of another tenant) and
       credit pulses of the other tenants, alone and together. Checks the
       APB setup, wait and access cycles, no entry taken before
       ``CTRL.enable``, the gradient beat and a held response beat taken in
       the second cycle, a held beat of the engine's tenant dropped as
       ``RSP_TAG``, the registers, ``ERR_COUNT`` and the log. With
       ``+own_credit``, three rounds also pulse the engine's own bit of
       ``req_credit_i`` and ``pay_credit_i`` (known failures)
   * - ``pool_tenant_cut`` (1, 2), ``pool_tenant_cut_layout`` (1),
       ``pool_tenant_cut_infer`` (1, 2)
     - 15 tenant changes of an idle engine, three of each: an old-tenant
       response cut after two beats and never ended, the same ended after
       the write, a new-tenant response begun before the write and ended
       after it, both at once, and old-tenant credit pulses after the write.
       One ``RSP_TAG`` for each response of the engine's tenant taken up
       where it stood, nothing for another tenant's beats, the engine idle
       with every credit, then the new tenant's traffic
   * - ``pool_grad_between`` (1, 2), ``pool_grad_between_layout`` (1)
     - 26 bags, 24 of them backward bags of 9 to 200 entries whose rows
       come 3 to 2,000 cycles after the bag's first entry is offered: single,
       back to back and around forward bags, with entry gaps and with output
       and row-port backpressure at a 20 to 400 cycle row server. Entries of
       every backward bag were taken both before and after its row
   * - ``pool_perf_fwd`` (1), ``pool_perf_fwd_slow`` (1)
     - 20,000 rows of forward bags of 1 to 64 entries, FP32 and BF16 mixed,
       back to back, at a 20-cycle and (``+latency=400``) a 400-cycle row
       server. Response-port use
   * - ``pool_perf_bwd`` (1)
     - 20,000 updates in bags of 1 to 64 with their gradient rows.
       Payload-port use
   * - ``pool_latency`` (1)
     - one bag at a time on an idle engine, its last request answered after
       the others. Output latency from the last response of a bag to its
       first output beat
   * - ``pool_perf_bags`` (1)
     - 1,900 one-entry bags each way. Bags per cycle on the output
   * - ``pool_sys_train`` (1, 2), ``pool_sys_train_small_ring`` (1, 2),
       ``pool_sys_train_full`` (1)
     - ``pool_sys_train.txt`` through the training engine into the training
       cache, with a flush of one table at a third of the bags and an
       invalidate of another at two thirds. Every pooled row, every payload
       and the memory image against NumPy. The cache at the layout size with
       the engine's ring at 128 slots, or 32 (``BZT_POOL_SYS_SMALL_RING``),
       and the cache at full size
   * - ``pool_sys_infer`` (1, 2), ``pool_sys_infer_small_ring`` (1, 2),
       ``pool_sys_infer_full`` (1)
     - ``pool_sys_infer.txt`` through the inference engine and cache, in the
       same three builds
   * - ``ada_ref_self`` (1)
     - the Adagrad model against every case file bit for bit, at every
       intermediate value and one request at a time, then five faults that
       the model must flag and responses out of order, a stray and a POISON
       response to a stepped update that must pass
   * - ``ada_rate`` (1, 2, 3)
     - ``bzt_ada_rate``: every triple of 20 special values of m, lr and eps,
       quotients that tie below the normal range, 4,000 exact and 8,000
       near-tie roots and quotients, 200,000 random operands, and a reset with
       inputs in flight. Half the random roots and every near-tie root take
       lr = sqrt(m) x 2\ :sup:`j`, so a root one unit off shows in k. Every k
       bit for bit, exactly ``RateLatency`` (33) cycles after its input
   * - ``ada_state`` (1, 2, 3), ``ada_state_macros`` (1, 2),
       ``ada_state_full`` (1)
     - ``bzt_ada_state`` with 1,024 words in flops, 4,096 words on two
       ``fakeram7_2048x39`` models, and 262,144 words in flops. Stepped
       updates at every spacing from 4 to 16 cycles but 7, fenced commands,
       ``READ`` under traffic, 6,000 random updates with bit flips, and six
       resets. A ``READ`` returns a state between the last written before it
       and the last started, and a command ends within
       ``FenceDrainCycles`` + n cycles (seven for a ``READ``)
   * - ``ada_intake`` (1, 2, 3)
     - ``bzt_ada_intake`` against a cycle model of its rules, twelve rounds
       of 20,000 cycles with other tenants' traffic, requests beyond the
       credits, setting changes, fences, held pops and two resets a round.
       After each round the host holds every credit and a lone lookup
       returns its credit three cycles after it is presented. A run fails if
       any of 18 listed cases is never reached
   * - ``ada_lanes`` (1, 2, 3)
     - ``bzt_ada_norm`` and ``bzt_ada_scale`` with models of the gradient
       buffer and payload queue: the cases of ``ada_steps.txt``, specials in
       every position, full rate, 2,500 random rows and updates with every
       place filled, and a reset. Each G bit for bit 32 cycles after beat 0,
       each payload beat against -(k x g), and a beat in every cycle of the
       full-rate window
   * - ``ada_csr`` (1, 2, 3), ``ada_csr_layout`` (1, 2)
     - ``bzt_ada_csr`` against a cycle model of the register map, with the
       header over DPI: reset values, every field, ``PSLVERR``, region and
       tenant checks, state commands, counters, the error log, and 20,000
       random accesses with 20 resets. A run fails if the random part misses
       any of its listed cases
   * - ``ada_issue`` (1, 2, 3)
     - ``bzt_ada_issue`` and ``bzt_ada_rsp`` with a row server answering out
       of order, in phases of about 6,000 cycles (backpressure, scarce
       credits, own responses, full rate, strays, tenant changes, resets).
       Order, exact credit counts with saturation at 255, ``RSP_STRAY`` and
       row error logging, a payload beat in at least 95 percent of full-rate
       cycles, and a lone lookup on the row port two cycles after its flight
       entry. A run fails if any of 18 listed cases is never reached
   * - ``ada_rsp_stray`` (1)
     - ``bzt_ada_rsp`` alone: a single-beat response with tag 3 leaves the
       input slice in the cycle in which ``fwd_i`` forwards tag 9, and no
       ``RSP_STRAY`` may be logged. A response with tag 9 sent while nothing
       is owed must log one ``RSP_STRAY`` with tag 9 and leave ``drained_o``
       and ``rsp_idle_o`` high
   * - ``ada_smoke`` (1, 2), ``ada_smoke_full`` (1)
     - ``bzt_ada_top`` at layout and full size with a simple host and a
       row server that answers in order after 20 cycles. Registers, ``INIT``
       of an FP32 and a BF16 region, a ``WRITE`` and two ``READ``, a lone
       lookup, then 400 mixed requests with an ``INIT``, a ``WRITE`` and a
       ``READ`` under traffic. ``STATUS``, counters, log and m of the most
       updated word against the model. No error response, reset or other
       tenant
   * - ``ada_rows`` (1, 2), ``ada_rows_layout`` (1)
     - registers after reset and refused writes, stepped updates of both
       formats with two of one row at every spacing from 0 to 24 cycles,
       shared state words, special gradients, an uncorrectable word stepped
       at spacings 0 to 16, row-server errors, state commands with one
       refused during an ``INIT``, each error code logged first after a
       clear, traffic beyond the credits or of other tenants, late row
       credits, ``TENANT`` writes, and 300 response credits of which 255 are
       held
   * - ``ada_stress`` (1, 2, 3), ``ada_stress_layout`` (1, 2)
     - eight rounds of 1,500 requests over twelve tables at random rates,
       row-server latency 20 to 400, up to 3% each of POISON and DECERR,
       settings, state commands, bit errors, ``TENANT`` writes and a cleared
       ``CTRL.enable`` under traffic. Every stepped word read back at the
       end
   * - ``ada_fence`` (1, 2), ``ada_fence_layout`` (1)
     - an ``INIT`` of a 2,048-word region (512 at layout size) and a
       ``WRITE``, with a lookup and a raw update in the two cycles after the
       access cycle, then updates of the first and last word and an update
       of a table without region. Then an update presented 0 to 16 cycles
       before the access cycle, and ``READ`` while one word is stepped back
       to back. At least one update must be admitted in or just before the
       access cycle, and one presented before it held by the fence
   * - ``ada_reset`` (1, 2), ``ada_reset_layout`` (1)
     - seven resets of the engine, host and row server in mid-traffic, one
       with stepped updates waiting with their state written, one inside an
       ``INIT`` and one in a run of updates of one row. In the first cycle
       after each, a lookup, a first payload beat, a response credit, a row
       response beat of another tenant and the setup cycle of an ``LR``
       write. The registers after each reset, the lookup refused as
       ``NO_CREDIT`` and the beat and the update behind it taken
   * - ``ada_perf_update``, ``ada_perf_hot``, ``ada_latency_lookup``,
       ``ada_latency_update`` (1 each)
     - ``tb_ada_perf`` with ``+measure=update``, ``hot``, ``lookup`` and
       ``latency`` at full size, a 20-cycle row server and full-rate
       credits: 20,000 stepped updates over ``ada_zipf_rows.txt``, 20,000 of
       one FP32 row, and 64 lone lookups and 64 lone updates after the
       engine is idle and a random wait
   * - ``ada_sys`` (1, 2), ``ada_sys_full`` (1)
     - the pooling engine, the Adagrad engine and the cache in a chain
       (section Adagrad engine system test)

Some cases are not run, because the specification makes them no test of
the block or leaves their outcome open. The Adagrad tests pulse no row
credit input in the first cycle after reset, which would return a credit
never spent. They clear counters and the log only at quiet points, because
the specification does not give the cycle in which a port event reaches a
counter. ``STALLS`` of the Adagrad engine is not checked, because its model
keeps no time. Faults of the Adagrad unit tests' kind were also planted by
hand in copies of intake (9), lanes (10), issue (12) and csr (6), and each
was reported on seed 1.

Isolation bound
~~~~~~~~~~~~~~~

The latency limits of the isolation tests come from the Interface
specification (section Isolation between tenants). Take the other tenants
that send requests while a quiet tenant is measured, N of them, with weights
adding up to W and at most M MSHRs held among them. The delay they can add
to each request of the quiet tenant is at most B, the sum of these terms:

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

A maintenance walk would add 4 (W + N) cycles, and no test runs one while it
measures. A tenant that has sent nothing takes no slot, pick or port cycle
and is not counted. ``interference_bound`` in ``dv/tb/bzt_iso_common.svh``
computes B and prints its terms. A latency passes when it is at most the
largest latency of the same kind (hit or miss) of the same tenant measured
alone in the same test, plus B. A miss is measured less its memory time.
The tests keep to the specification's conditions while they measure:

* The quiet tenant grants response credits, keeps ``rsp_tready_i`` high and
  stays within its MSHR and response-row minimums, and every check fails
  when the ports show it past either.
* No other tenant has an operation in a data array bank. The flood of
  ``tb_iso_quota`` has an empty way mask, the stalled tenant of
  ``tb_iso_stall`` has stopped issuing, and the filler of ``tb_iso_wbfull``
  has no request left. Traffic in which another tenant hits is measured
  with no bound.
* The quiet tenant of ``tb_iso_wbfull`` has a write-back minimum of 0, so by
  the specification (section Tenant registers) its miss is not allocated
  instead of waiting, and the bound applies to that miss.

.. list-table:: Limits of the isolation tests (layout size in parentheses)
   :header-rows: 1

   * - Test
     - Limits
   * - ``tb_iso_quota``
     - W = 1 and N = 1. B is 119 (47) against the flood at its cap
       (M = 24 (6)), 151 (63) at the pool (M = 32 (10)) and 119 (47) without
       credits. The quiet tenant holds at most 8 (2) reads and 4 (2)
       response rows. The flood's reads reach exactly 24 (6) at its cap and
       32 (10) at the pool, and its response rows exactly 16 (4) without
       credits. With AW held off the flood makes 24 to 30 (6 to 12) reads
       (MSHR cap plus write-back cap plus four entries that can drain W
       ahead of AW), and the quiet tenant's two lookups of its changed rows
       count two misses and no hit. ``RREADY`` never low
   * - ``tb_iso_stall``
     - W = 1 and N = 1. Without credits M is the stalled tenant's response
       cap of 16 (4), so B is 87 (39). With the payload held M = 0 and B is
       15. The 2,000-hit stream takes at most its cycles alone plus B. The
       first tenant holds at most 4 (2) reads and 16 (4) response rows, and
       the stalled tenant exactly 16 (4) rows, and 9 requests outstanding
       while its payload is held. ``RREADY`` never low
   * - ``tb_iso_wbfull``
     - W = 1, N = 1 and M = 24 (16), so B is 119 (87). Each miss with the
       buffer full adds one to ``MISSES`` and ``ADMITS`` only, and no AW
       handshake occurs while AW is held off. After the drain the filler has
       24 misses, 24 rejects and 6,144 ``WB_BYTES``, and the quiet tenant
       one hit, one miss, one admit and 256 ``WB_BYTES``

Stress test
~~~~~~~~~~~

``tb_stress`` sends at least 50,000 accepted requests a seed from every
tenant in two reset epochs. Each epoch draws a new configuration:

* two or three tables a tenant, FP32 or BF16, of 1,500 to 12,000 rows, so
  most requests miss and evict. One table starts 1 MiB below the top of the
  address space in the second epoch (and the first on about half the
  seeds), so its rows past 4,095 wrap to address 0. A tenant sends 10 to 40
  percent of its requests to 16 hot rows a table and 10 to 60 percent
  updates (training only). About 1.5 percent of requests are answered
  DECERR;
* tenants 0 and 1 on one and two ways and the others on random masks,
  weights from 0 to 15, MSHR, response-row and write-back minimums that sum
  to at most the pool with caps from 1 to the pool (with ``+caps_above_pool``
  one cap in eight from the pool plus one to 255), a write-back minimum of
  at least 1 for every tenant of the training top, sketch regions of random
  size, and aging windows of 8 to 1,500 lookups (off for about one tenant in
  eight);
* a memory with random 80 to 400 cycle latency, interleaved R beats, B out
  of order and random readies, SLVERR or DECERR on every fill of three
  ranges of 4 to 8 rows and three hot rows, and on every write of one or two
  hot rows of about half the tenants. In the second epoch one tenant gets
  two failing rows more than its share, so its tables can be poisoned whole;
* hosts with random request, payload, credit and ready rates redrawn every
  3,000 to 15,000 cycles, payloads held up to 300 cycles or sent before
  their request, and one tenant that grants no response credit for 5,000 to
  40,000 cycles at a time.

Under traffic two workers write flushes and invalidates of a table, a tenant
or everything and ``POISON_CLEAR`` at random times, and a third rewrites way
masks and weights. A refusal fails the test unless another command was busy
or the same place finished a poison clear less than 5,000 cycles before.
Each epoch ends with a drain, a flush of everything and the counter check.
The second starts with reset asserted between clock edges under traffic and
maintenance, after which the model and configuration start over. The checks
are:

* every response. A row whose writes fail holds the value built by its
  updates answered OKAY or, once the block may have dropped it (after a
  POISON response or while a maintenance command of its table runs), HBM's
  value, and its responses may be POISON;
* after each maintenance command, every row in scope holds in HBM a value
  it had between the write of the command and its completion, and after the
  final flush HBM equals the model;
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

Plusargs change the run for investigation: ``+requests=N``,
``+no_fill_errors``, ``+no_write_errors``, ``+no_poison_full``,
``+no_error_count`` and ``+wb_minimum_zero`` (write-back minimums from 0,
which the specification allows only for tenants that send no updates).

Adagrad engine system test
~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_ada_sys`` (``dv/ada/sys/``) places the Adagrad engine between
``bzt_pool_train_top`` and ``bzt_train_top``, with the memory model at 80 to
400 cycles. The engine's ``host_req_ready_o`` drives the pooling engine's
request ready and its ``row_req_ready_i`` is tied high. ``ada_sys`` runs the
cache and store at the layout size (four tenants, 32 sets, 16 MSHRs, 1,024
state words) and ``ada_sys_full`` at full size. The seed sets the stream
rates, the output backpressure and the memory latencies. All tables belong
to tenant 2.

.. list-table:: Tables of the system test
   :header-rows: 1

   * - Table
     - Format and rows
     - State words
   * - 5, 6
     - FP32, 512 and 64
     - 0x000 to 0x1FF, and 0x1C0 to 0x1FF shared with table 5
   * - 17, 45
     - FP32 and BF16, 1,024 each
     - none (raw)
   * - 40
     - BF16, 384
     - 0x200 to 0x37F
   * - 50, 51
     - FP32 and BF16, 32 each
     - 0x380 to 0x39F and 0x3A0 to 0x3BF

The trace is sent in five runs. Between runs the harness waits until the
last bag has left and the engine reads idle with every credit home
(``STATUS`` 0x00081001), and then writes the settings of the next run.
Other actions are made under traffic once a given number of bags are out.

.. list-table:: Runs of the system test
   :header-rows: 1

   * - Run
     - Bags
     - Before the run
     - Under traffic
   * - 1
     - 128 over tables 5, 6, 17, 40, 45
     - ``LR`` 0.1, ``EPS`` 1e-8, ``INIT`` of 5, 6 and 40
     - cache flush of table 5 after 64 bags
   * - 2
     - 96, no update of table 40
     - ``LR`` 0.05, ``EPS`` 1e-3, ``WRITE`` of the most stepped word of 5
       and 40
     - ``INIT`` of 40 after 24 bags, cache flush of the tenant after 60
   * - 3
     - 128
     - none
     - ``CTRL.enable`` cleared for 3,000 cycles after 32 bags, cache
       invalidate of table 40 after 64
   * - 4
     - 64 over tables 50, 51, 17, 45 with zeros, subnormals, overflowing
       squares or products, infinities and NaNs
     - ``INIT`` of 50 and 51
     - cache flush of table 51 after 32 bags
   * - 5
     - 48, each entry of 5, 40, 17 and 45 naming a failing row with
       probability 0.15
     - reads of two rows of each of 5 and 17 fail with SLVERR and of 40 and
       45 with DECERR. No earlier run touches them
     - cache flush of the tenant after 24 bags

Rows are Zipf (exponent 1.1). Bags are backward with probability 0.45 (0.6
in run 4, 0.5 in run 5), BF16 with 0.45, and hold 1 to 32 entries (16 in runs
4 and 5). The trace has 464 bags (235 backward, 31 POISON), 6,731 entries,
3,498 lookups, 1,628 stepped and 1,447 raw updates and 842 updated rows, and
50 requests name the eight failing rows. The ``INIT`` under traffic rewrites
a region that no update of its run reaches, and every other command and
setting comes with the chain drained, so the expected values do not depend
on timing. By the cache interface specification (section Errors) every
request of a failing row waits on a failing fill and is answered POISON. The
state step taken at admission of a stepped update answered POISON stays, and
the next update of the word uses it. A POISON forward bag's data is not
compared (Pooling engine interface specification, section Output).

The harness checks the host link (requests in entry order, no tag reused
before its response, POISON for a failing row and OKAY otherwise), the
admissions (credit pulses taken in order, payload credits with updates only,
no stepped update from an ``INIT`` or ``WRITE`` access cycle to the last busy
``STATE_STATUS`` read, none while ``CTRL.enable`` is clear, command end
bounds as in the harness), the row link (requests in entry order, one
response credit the cycle after each request, stepped payloads bit for bit
against the generator, raw payloads equal to the pooling engine's, POISON
counts), every output beat, and at the end every updated row of the image
bit for bit, no write of a failing row, every state word by ``READ``, and
the counters of all three blocks. The cache's ``ERR_COUNT`` lies between 1
and the requests of failing rows, because one failed fill can serve several
requests. No error interrupt is raised before the first failing row and all
three are raised at the end. The test sends no error on B, no RAM fault, no
other tenant's request and no reset, and the engine makes no own response.

Corner cases
~~~~~~~~~~~~

.. list-table:: Corner cases of the requirements
   :header-rows: 1

   * - Corner case
     - Entries
   * - an update to a row whose write-back is in flight, followed by a read
     - ``top_corner_wb_update``
   * - a way mask shrunk while dirty rows live in the removed ways
     - ``top_corner_way_mask``
   * - a fill error with merged lookups and updates
     - ``top_corner_fill_merge``
   * - a sweep halving a counter word that is being incremented
     - ``sketch_sweep``
   * - a table flush while updates to it keep arriving
     - ``top_corner_flush_updates``

The findings of the design review and the protocol models name their tests
in the Design review document.

Results
-------

The figures below were measured by ``make test`` on seed 1 at full size,
unless another seed or size is named. Every measured target is met. The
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
   * - eight waiters per miss: cycles between responses of a row, last R
       beat to last response, responses per cycle
     - none set (the replay issues one beat a cycle)
     - 8.40, 85.2, 0.246
     - ``perf_merge_miss``
   * - W use, 16 queued write-backs, and a flush of 4,096 dirty rows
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
   * - Adagrad row payload cycles with a beat, Zipf rows, and one hot row
     - at least 95%
     - 100% (80,000 beats in 80,000 cycles) and 100%
     - ``ada_perf_update``, ``ada_perf_hot``
   * - lone lookup, host request port to row request port, 64 samples
     - at most 6 cycles
     - 5 in every sample
     - ``ada_latency_lookup``
   * - lone update with every credit held, last host payload beat to row
       request port, 64 samples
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
dirty row every five cycles (4,096 writes in 20,463 cycles), not by W. Two
windows of the Zipf tenant alone gave 0.5679 and 0.5670, so that measurement
repeats to about 0.001.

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
   * - quiet tenant's largest miss alone, then against the flood at its
       cap, at the pool and without credits
     - alone plus 119, 151, 119 (47, 63, 47)
     - 20, then 27, 23, 27 (20, then 27, 27, 27)
   * - first tenant's 2,000-hit stream alone, beside a tenant without
       credits, beside a tenant holding its payload
     - alone plus 87 (39), then plus 15
     - 8,012, 8,012 and 8,012 cycles
   * - that stream's largest hit and miss latency in the three cases
     - alone plus 87 (39), then plus 15
     - hits 71, misses 20 in every case
   * - both running tenants' stream in the three cases
     - none
     - 8,012 cycles in every case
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

Against the read behaviours of the memory model, the quiet tenant alone
measured 20 cycles, or 22 on seeds 2 and 3 with deferred bursts, and each
limit is that plus B.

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
no limit. In each stress run the memory made 23,364 to 26,096 set-aside
bursts, 366,798 to 400,215 pause cycles or 11,226 to 12,606 deferred bursts,
out of 37,000 to 43,300 bursts.

The gate-level lists define ``BZT_NETLIST``, so the harness instantiates the
synthesized netlist without size parameters and stops unless it runs at the
layout size. The engines' reset tests (``tb_pool_gate_reset``,
``tb_ada_gate_reset``) start the netlist from an unknown state, hold reset
for 8 cycles, check that the handshake, credit and interrupt outputs, ``pready_o`` and
``pslverr_o`` are known in reset and for 200 cycles after it, that the
handshake and credit outputs and ``pready_o`` are low in reset, and read the
identification registers. With ``tb_pool_rows`` they
passed on both pooling tops (``make pnr-gate-pool_train
pnr-gate-pool_infer``, commit ff2879b, seed 1), and with ``tb_ada_smoke`` on
the Adagrad engine (``make pnr-gate-ada``, seed 1). The routed netlists were
proved equal to their RTL (Synthesis, sections Layout results and Adagrad
engine layout).

Cover points
------------

The cover points are covergroups in ``dv/tb/bzt_cover.sv``,
``dv/pool/tb/bzt_pool_cover.sv`` and ``dv/ada/tb/bzt_ada_cover.sv``. Each is a
class of groups that a module, bound into its harness by the coverage build
only, builds at the first clock edge. A class is used because Verilator
samples a group declared in a module with several instances from one
instance only, and a shared build holds one instance per test. The report
of ``make coverage`` reads the bins from the coverage data, where a bin is
named ``__vlAnonCG_<group>.<point>.<bin>``. An event that lasts several
cycles is sampled in its first cycle.

.. list-table:: Cache covergroups
   :header-rows: 1

   * - Group
     - Bins
     - Sampled from
   * - ``response_cg``
     - opcode x status (OKAY, POISON, DECERR) x table format
     - last response beat, with the format at acceptance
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
       admitted but not placed (no-allocate fallback), fill error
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
     - uncorrectable word read by a lookup hit, an update hit and a
       write-back
     - data array completions and the write-suppressed event
   * - ``quota_cg``
     - a tenant at exactly its cap of response rows, MSHRs and write-back
       entries
     - quota counters of egress, mshr and wbuf
   * - ``aging_cg``
     - end of an aging window, start of a sweep, a lookup of the tenant being
       swept
     - sketch epoch and sweep registers
   * - ``reset_cg``
     - reset with reads, writes or responses outstanding, and a request in
       the first cycle after reset
     - reset, memory port and reference model. The outstanding counts are
       those at the last edge before reset, because a test clears the
       model's requests just before it asserts reset

The pooling engine's groups sample its ports only. From the APB port the
module keeps ``TENANT``, ``CTRL``, ``FORMAT_LO`` and ``FORMAT_HI`` as
written, and from the row port the requests not answered by tag, the credits
held and the response it follows, by the Pooling engine interface
specification (sections Responses and Index entries and bags).

.. list-table:: Pooling engine covergroups
   :header-rows: 1

   * - Group
     - Bins
     - Sampled from
   * - ``pool_bag_cg``
     - bag size (one empty entry, one entry, 2 to 8, 9 to 64, over 64) x
       direction x format of the first entry
     - index entry with TLAST
   * - ``pool_status_cg``
     - direction x status (OKAY, POISON, DECERR)
     - last output beat, from TUSER
   * - ``pool_entry_cg``
     - lookup, update, an empty bag, an empty entry in a longer bag, entries
       refused as ``FORMAT``, ``DIRECTION`` and ``BACKWARD``
     - every index entry taken
   * - ``pool_flow_cg``
     - a full ring (``NumSlots`` requests not answered), the output's
       backpressure reaching issue, a full gradient buffer, a gradient row
       completed before its bag's first entry, between its entries or after
       its last
     - row, output, index and gradient ports
   * - ``pool_tenant_cg``
     - a ``TENANT`` write that changes the tenant, one of the same tenant,
       one refused, one with partial strobes
     - access cycle of a ``TENANT`` write
   * - ``pool_response_cg``
     - a response taken with status OKAY, POISON, DECERR or 3, dropped as
       ``RSP_TAG``, ``RSP_OPCODE``, too short or too long, of another
       tenant, and cut by a tenant change
     - response port
   * - ``pool_reset_cg``
     - reset with requests not answered, a payload half sent or an output
       beat waiting, and an APB setup, index entry, gradient beat, response
       beat and credit pulse in the first cycle after reset
     - reset and the first cycle after it

The output's backpressure reaches issue in a cycle in which the output has
been stalled and no request presented for 32 cycles, while ``CTRL.enable`` is
set, an entry waits, a request credit (and in training a payload credit) is
held and every backward bag taken has its row. A gradient row counts as
before its bag when its last beat is taken before the bag's first entry, and
as after when all the bag's entries were taken first.

The Adagrad engine's groups sample its ports and its registers as APB shows
them. The module keeps ``TENANT`` and each table's ``TABLE_CTRL``,
``TABLE_STATE_BASE`` and ``TABLE_STATE_ROWS`` as written and taken, and the
intake queue by the Adagrad engine interface specification (section Requests
and credits): the credit pulses of a cycle are counted before the requests
taken in the cycle before, a request of another tenant or one that finds 16
queued is refused, each pulse of ``host_req_credit_o`` admits the head with
the settings in force, and an admitted request stays in a flight list until
it is taken on the row port or answered by the engine.

.. list-table:: Adagrad engine covergroups
   :header-rows: 1

   * - Group
     - Bins
     - Sampled from
   * - ``ada_update_cg``
     - table format x Adagrad or raw table
     - every update admitted
   * - ``ada_region_cg``
     - format x place in the state region (row 0, last row, between, at or
       above the state row count)
     - every update of an Adagrad table admitted
   * - ``ada_request_cg``
     - lookup, stepped update, raw update
     - row request handshake
   * - ``ada_state_cg``
     - ``INIT``, ``WRITE`` and ``READ`` taken, an ``INIT`` or ``WRITE``
       within 38 cycles of a stepped admission, an own POISON whose poisoned
       state came from the store or from the update before
     - ``STATE_CMD`` writes, host response port
   * - ``ada_response_cg``
     - own DECERR, own POISON, and POISON and DECERR (or status 3) from the
       row server to a stepped update
     - host and row response ports
   * - ``ada_flow_cg``
     - a full intake queue (16), a full gradient buffer (48 rows), a full
       flight queue (64), no downstream request or payload credit while one
       waits
     - host and row ports
   * - ``ada_register_cg``
     - a ``TENANT`` write refused, a ``TABLE_STATE_BASE`` or
       ``TABLE_STATE_ROWS`` write refused
     - APB access cycle, all strobes set
   * - ``ada_error_log_cg``
     - each of the ten codes
     - ``ERR_STATUS`` reads with the valid bit set

An update takes its state from the update before when the last stepped
update admitted before it is of the same word and at most seven cycles
earlier. An own response is a last host beat with POISON or DECERR whose tag
is that of an update admitted and not yet sent downstream. A row-server error
counts for a stepped update when the last request sent with its tag was one.
The ports do not show when scale frees a place, so the gradient buffer bin
counts the payload rows held before admission plus the admitted updates
whose payload has not left the row port or that the engine has not
answered. That count can exceed the engine's own by its payload queue and
slice, so the bin shows 48 rows in the engine or behind it. The flight queue
likewise counts a request until its handshake, the two entries of the
request slice included. The error log keeps only the first event after a
clear, so a code is sampled only where a test clears the log before the
event.

Coverage
--------

``make coverage`` builds the runs under Verilator with line, branch and
covergroup coverage, merges the data with ``verilator_coverage``, and prints
each unit's line and branch figures and the hits of every cover bin. Only
``rtl/`` is instrumented for lines and branches (``dv/coverage.vlt``). A
block of statements is one line point and each arm of an ``if`` or ``case``
one branch point. A point counts as hit when any run hit it, in any build,
size or variant. The merged data is left in ``build/coverage/merged.dat``,
the annotated sources in ``build/coverage/annotated`` (``%000000`` marks a
point never hit) and every point and bin not hit in
``build/coverage/gaps.txt``.

The cache's units are those of the Microarchitecture page, with
``bzt_fp_add`` in gradacc and the packages, ``bzt_quota``, ``bzt_ram_sp`` and
``bzt_queued_bank`` in ``shared``. The pooling engine's are ``pool_csr``,
``pool_cmd`` (with ``bzt_pool_cmd_grad``), ``pool_issue``, ``pool_scale``,
``pool_lanes`` (``bzt_fp_mul``, ``bzt_fp_narrow``), ``pool_rob``,
``pool_mac`` and ``pool_out``. The Adagrad engine's are ``ada_csr``,
``ada_intake`` (with ``bzt_ada_intake_buffer``), ``ada_norm``, ``ada_state``,
``ada_rate``, ``ada_scale``, ``ada_issue`` and ``ada_rsp``. The engines' tops
and cores hold no point, and a shared leaf counts in the unit that already
holds it.

The target fails when the line or branch total is below 90 percent, when a
file of the pooling engine (``rtl/bzt_pool_*.sv``, ``bzt_fp_mul``,
``bzt_fp_narrow``) or of the Adagrad engine (``rtl/bzt_ada_*.sv``) is below
90 percent of its own lines or branches, when a bin is not hit, when a
covergroup has no data because no run built its harness, when a unit has no
points or a point lies in a file of no unit, and when a test not in
``dv/known_failures.txt`` fails, a build fails or a data file is missing.

Coverage runs
~~~~~~~~~~~~~

By default, as in CI, ``make coverage`` makes the 13 runs of
``dv/coverage_runs.txt``, on seed 1, from a random value in every register.
``make test TEST_ARGS=--leave-coverage-runs``, as CI runs it, leaves these
runs out, so they run under Verilator only, and a failure here fails CI as
in ``make test``. Every other seed runs only in the simulator, where no
coverage is counted.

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

No inference build of the cache and no build of the Adagrad engine at the
layout size is in the list. The list is chosen by ``dv/coverage.py`` from
the data of candidate runs, and it must be chosen again when the RTL or the
tests change::

    make coverage COVERAGE_ARGS=--candidates TESTS="..."
    make coverage COVERAGE_ARGS=--select TESTS="..."

``--candidates`` runs every entry on its first seed (``--all`` runs every
seed) and keeps each run's data and the CPU time of every build and run.
It leaves out an entry whose file list has ``_layout`` in its name when
another entry runs the same test module from a list without it, and skips
``ref_fp_self``, whose list holds no RTL. ``ada_ref_self`` does not build
under Verilator 5.052, which lacks a string conversion for a queue of the
model's event structs. ``--select`` takes runs one at a time, each the run
that adds the most waived-out line and branch points and bins per CPU
second, counting a build not yet taken. It goes on until every bin that a
candidate hit is hit and lines and branches reach 95 percent of the
candidates' points, then drops runs that later runs made redundant.
``--add`` replaces the runs of the named tests only, and ``--file-goal 90
--file-pattern 'rtl/bzt_pool_*'`` goes on until each matching file reaches
that share. The cache's five runs were chosen from 90 candidates (commit
08c1f30), the pooling engine's six from 15, and the Adagrad engine's two from
24 (commit 208fd0e, with the system test left out).

The harness tests of one file list share one build, whose top
(``tb_shared``) holds one harness and every test of the run, because
Verilator gives every instance of the block its own code. A unit test keeps
its own build. Harness builds are compiled at ``-O1`` with functions split
at 200 statements in 12 pieces (``COVERAGE_CFLAGS``, ``COVERAGE_SPLIT``,
``COVERAGE_GROUPS``). Unit builds are compiled at ``-O0`` and not split
(``COVERAGE_UNIT_CFLAGS``), because with split functions the tagpipe unit
test lost a stimulus struct local to a task and failed in that build only.
``COVERAGE_JOBS`` builds (one per four cores) with ``COVERAGE_THREADS``
compilers each and ``COVERAGE_RUNS`` runs go on at once, and ccache, where
installed, shares one compile of Verilator's runtime.

Waivers
~~~~~~~

A point is left out only when no passing run of a shipped build can reach it
or Verilator cannot count it. Each waiver stands in
``dv/coverage_waivers.txt`` with its reason, and the report prints the
points it removed and how many of those were hit. A waiver names a source
line, so the other arm of a waived branch is left out with it.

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
       a ``return`` in a function. In the dataarr unit test the function was
       entered 881,504 times and the else arm counted 664,459, so the return
       arm ran 217,045 times
   * - saturation of ``copy_age_q`` in ``bzt_mshr`` and of ``drain_held_q``
       in ``bzt_wbuf``
     - simulation-only counters read only by the assertions
       ``CopyServedInLimit`` and ``DrainHoldEnds``, which fail in any cycle
       where the counter saturates

Coverage results
~~~~~~~~~~~~~~~~

On commit 208fd0e, ``make coverage`` passed with the 13 runs: all 213 bins
(86 of the cache, 75 of the pooling engine, 52 of the Adagrad engine), 1,053
of 1,059 line points (99.4 percent), 2,098 of 2,120 branch points (99.0
percent), 11 points waived (4 of them hit), every engine file at 90 percent
or more (``bzt_ada_rate`` lowest, 90.2 percent of lines and 95.7 of
branches), and 28 points not hit. The Adagrad engine's units reached 219 of
224 lines and 486 of 490 branches. The table gives each unit as measured on
commit 6470678, with the Adagrad engine's former layout-size runs.

.. list-table:: Line and branch points hit by unit, ``make coverage``, commit 6470678
   :header-rows: 1

   * - Unit
     - Line
     - Branch
   * - top, ports, keyhash, gradacc, egress, shared
     - every point (146)
     - every point (208)
   * - csr
     - 50 of 50
     - 140 of 142
   * - ingress
     - 19 of 19
     - 53 of 54
   * - tagpipe
     - 66 of 67
     - 106 of 106
   * - sketch
     - 51 of 51
     - 86 of 88
   * - mshr
     - 131 of 131
     - 251 of 256
   * - dataarr
     - 114 of 114
     - 141 of 142
   * - wbuf
     - 80 of 80
     - 161 of 164
   * - axim
     - 37 of 37
     - 91 of 92
   * - maint
     - 41 of 41
     - 49 of 50
   * - pool_csr
     - 20 of 20
     - 60 of 62
   * - pool_cmd, pool_issue, pool_scale, pool_lanes, pool_rob, pool_mac,
       pool_out
     - every point (121)
     - every point (266)
   * - ada_csr
     - 25 of 25
     - 101 of 102
   * - ada_intake, ada_norm, ada_scale, ada_issue, ada_rsp
     - every point (119)
     - every point (246)
   * - ada_state
     - 36 of 37
     - 93 of 94
   * - ada_rate
     - 38 of 41
     - 44 of 46
   * - total
     - 1,052 of 1,057 (99.5 percent)
     - 2,096 of 2,118 (99.0 percent)

The points not hit are not waived, because runs that CI makes in the
simulator only reach them. Among the cache's are three arms that only the
inference variant takes (``Training`` false in ``bzt_dataarr_egress``,
``bzt_mshr_replay`` and ``bzt_maint``) and the weight-0 arms of ``bzt_axim``
and ``bzt_ingress``, all hit by the cache's 90 candidates. No candidate
reaches the saturation arms of the 32-bit counters in ``bzt_pool_csr`` and
of the counter add in ``bzt_ada_csr``, nor the ``default`` of the Adagrad
state unit's command state. Every test that passes under ``make test`` also
passes in its coverage build.

Formal checks
-------------

SymbiYosys proves the tag, MSHR and write-back rules on tagpipe, mshr and
wbuf, each unit alone, at two tenants, four sets, four ways, four MSHRs, four
response rows, four write trackers and four write-back entries. Each rule is
one clocked expression (``assert property`` with ``disable iff`` on the
reset and no implication or sequence), because Yosys reads the design
through ``read_slang`` and takes nothing more. The units' own assertions are
left out of the proofs, except the MSHR's ``CopyWaitsForNoWrite``,
``TakenErrorCurrent`` and ``NoErrorAfterTaken``, which the MSHR harness
restates as immediate assertions. Each harness in ``formal/`` drives every
input from a free value and constrains it by assumptions that follow the
unit interfaces of the microarchitecture pages. Run the default jobs with
``make formal``, one a core unless ``FORMAL_PARALLEL`` is set, or one job
with ``make formal FORMAL_JOBS=mshr:check``. It writes each job's log under
``build/formal`` and prints each job's mode, depth, result and times. A job
passes only when SymbiYosys reports PASS. A counterexample, a cover point
not reached, an undecided proof, a job past ``FORMAL_TIMEOUT`` (1,200 s) and
a job that cannot start all fail.

A prove job of depth k checks the rules and invariants by BMC for k steps
from reset and shows that k steps on which they hold are always followed by
one on which they hold. A rule proved so holds in every reachable state. A
bounded job (BMC of depth N) shows that no trace from reset breaks a rule
within N steps, and the last state checked is that of step N - 2. Slots are
four cycles apart, so depth 24 covers five slots.

.. list-table:: Formal jobs of ``make formal``
   :header-rows: 1

   * - Job
     - Engine
     - Depth
     - What it runs
   * - ``tagpipe:prove``, ``mshr:prove``, ``wbuf:prove``
     - ``smtbmc bitwuzla``
     - 7, 8, 8
     - the unit's unbounded rules and invariants by k-induction
   * - ``mshr:check``
     - ``abc bmc3``
     - 24
     - the three MSHR rules that stay bounded, as BMC from reset
   * - ``tagpipe:cover``, ``mshr:cover``, ``wbuf:cover``
     - ``smtbmc bitwuzla``
     - 24
     - rule triggers, error paths and a trace of the full depth
   * - ``mshr:bound``, ``wbuf:bound``
     - ``abc bmc3``, and ``abc scorr; bmc3``
     - 58, 47
     - the retirement bound as BMC in its bounded environment
   * - ``mshr:reach``, ``wbuf:reach``
     - ``smtbmc yices``
     - 58, 47
     - the full-depth cover of the bounded environment alone, because
       ``abc bmc3`` does not check that the assumptions can still be met
   * - ``pool_rob:prove``, ``pool_grad:prove``
     - ``smtbmc bitwuzla``
     - 3
     - the ring's and the buffer's rules without a bound
   * - ``pool_rob:cover``, ``pool_grad:cover``
     - ``smtbmc yices``, ``smtbmc bitwuzla``
     - 24
     - cover points and the full depth
   * - ``ada_state:prove``, ``ada_credit:prove``
     - ``smtbmc bitwuzla``
     - 4, 2
     - the state step and credit rules without a bound
   * - ``ada_state:cover``, ``ada_credit:cover``
     - ``smtbmc yices``, ``smtbmc bitwuzla``
     - 42, 16
     - cover points and the full depth

Jobs outside the defaults: ``tagpipe:check`` and ``wbuf:check`` (BMC of the
rules that the prove jobs decide without a bound), ``pool_rob:check`` and
``pool_grad:check`` (BMC to depth 24, which passed when tried), and
``ada_state:check`` and ``ada_credit:check``, which have not been run.
``mshr:boundcover`` and ``wbuf:boundcover`` cover the bounded environments.
One run of ``mshr:boundcover`` reached the four error covers by step 22 and
was stopped at step 50 after 660 s without a hold close to the bound, so it
failed, and ``wbuf:boundcover`` was not run. In ``make formal`` every prove
job was decided, no check found a counterexample and every cover point was
reached.

.. list-table:: Tag, MSHR and write-back rules
   :header-rows: 1

   * - Rule
     - SVA name
     - Kind
   * - A key is resident in at most one way
     - ``TagKeyInOneWay``
     - unbounded
   * - A key with an open MSHR is not also resident
     - ``TagPendingNotResident``
     - unbounded
   * - The decision compares the keys that retirements placed
     - ``TagReadAgrees``
     - unbounded
   * - No MSHR is allocated for a key that has an open one
     - ``TagAllocOneOpenPerKey``
     - unbounded
   * - A merge goes into the open MSHR of its key
     - ``TagMergeIntoOpen``
     - unbounded
   * - Allocation only inside the tenant's way mask
     - ``TagAllocInMask``
     - unbounded
   * - A victim never has an open MSHR, so never merged waiters
     - ``TagVictimNotPending``
     - unbounded
   * - A victim way is not reserved by another MSHR
     - ``TagVictimNotReserved``
     - unbounded
   * - At most one open MSHR per key
     - ``MshrOneOpenPerKey``
     - unbounded
   * - The key match names the open MSHR of the key, or none
     - ``MshrMatchTruthful``
     - unbounded
   * - No allocation for a key that has an open MSHR
     - ``MshrAllocNoOpenOfKey``
     - unbounded
   * - A merge goes into an open MSHR of its key
     - ``MshrMergeIntoOpen``
     - unbounded
   * - No tenant reserves an MSHR at or above its cap, unless below its
       minimum
     - ``MshrReserveWithinCap``
     - unbounded
   * - An MSHR allocated from a write-back entry waits for no write
     - ``CopyWaitsForNoWrite``
     - unbounded
   * - No AR of a key before the awaited write has its B, nor after that B
       failed
     - ``MshrNoReadBeforeWriteDone``
     - depth 24
   * - A retirement taken carries the MSHR's current fill error
     - ``TakenErrorCurrent``
     - depth 24
   * - An MSHR gains no error once its retirement is taken
     - ``NoErrorAfterTaken``
     - depth 24
   * - An MSHR allocated by cycle 7 is held at most 48 cycles
     - ``MshrHeldInLimit``
     - depth 58, bounded environment
   * - One live write-back entry per key
     - ``WbufOneLivePerKey``
     - unbounded
   * - Of two entries of one key the older is superseded
     - ``WbufOlderSuperseded``
     - unbounded
   * - The key probe reports the newest write of the key awaiting B
     - ``WbufProbeShowsWrite``
     - unbounded
   * - At most one write of a key between AW and B
     - ``WbufOneWriteOfKeyInFlight``
     - unbounded
   * - Writes of one key complete in allocation order
     - ``WbufWritesOfKeyInOrder``
     - unbounded
   * - A completion only for a pending write
     - ``WbufDoneForPendingWrite``
     - unbounded
   * - A write-back entry allocated by cycle 4 is held at most 40 cycles
     - ``WbufHeldInLimit``
     - depth 47, bounded environment

The write-back cap of a tenant is not a formal rule. Three MSHR rules stay
bounded because an induction step finds states in which the harness's count
of R and forwarded beats disagrees with what the fill buffer has settled, and
the invariants that follow each beat through the fill buffer and replay were
not written. The hold rules stay bounded because an induction step starts
from any hold count, and bounding each counter by its entry's state was not
attempted. ``abc pdr`` did not decide the bounds within five minutes.

The invariants that make the rules inductive are assertions proved in the
same jobs, and none restricts the environment. Those in the checkers also
run in the simulator:

* tagpipe: ``TagRamHoldsResident`` (the tag RAM holds every placed key but
  one placed in the last three cycles), ``TagOneOpenPerKey``,
  ``TagOpenWaysDistinct``, ``TagOpenWayReserved``, ``TagReservedByOpen``,
  ``TagOnlyBuiltWays``, ``TagResidentInHashedSet`` and ``TagOpenInHashedSet``;
* mshr: ``MshrTenantInRange``, ``MshrQuotaCountsHeld`` (a tenant's quota
  count is its valid MSHRs plus its undecided reservations),
  ``MshrHeldInPool``, ``MshrOpenNotRetired``, ``MshrOfferUnused`` and
  ``MshrOfferWhileReserved``;
* wbuf: ``WbufTrackerAgrees`` (the tracker's busy writes are the pending
  writes), ``WbufRequestsFree``, ``WbufEntriesTracked``, ``WbufPendingOrder``
  (a strict total order) and ``WbufKeyWritesChained``.

The harness invariants, proved only, tie each harness's models of the
neighbouring units (the MSHR table, the slot pipeline, the AXI model's W
order and B owed, the W FIFO and the copy-in beats) to the unit. The wbuf
harness can send a copy-in beat while that source's skid is full, which the
unit's assertion ``CopySkidNoOverflow`` forbids but the proof leaves out, so
the harness is looser than the interface there.

Retirement bounds
~~~~~~~~~~~~~~~~~

The hold of an entry is the cycles in which it is valid. The bound jobs
assume memory latency L = 6 and stall K = 0. For mshr, the four R beats of a
fill arrive within L cycles of its AR, the forwarded beats and an awaited
write within L of the allocation, the readies of AR, replay, payload,
gradacc and the write-back offer are never low for more than K cycles, the
data array reads final rows oldest first, and a slot starts within K cycles
of the timer. R beats may fail, forwards may be poisoned and writes may fail.
For wbuf, the copy-in beats arrive within L cycles of the allocation, B
within L of the last W beat, AW and W ready are low at most K cycles, probes
hit any key in every slot, and no copy-in beat is poisoned, no B fails and
the poison store is neither probed nor cleared. With those errors allowed,
step 46 of ``wbuf:bound`` was not decided in 18 minutes.

With N\ :sub:`m` MSHRs, N\ :sub:`r` response rows and N\ :sub:`e` write-back
entries, the Microarchitecture page's stage rules give
B\ :sub:`mshr` = max(L + K, R + C) + K + 1 + L + max(R, T) + C + 2, where
R = N\ :sub:`r` (4 (K + 1) + 3), T = N\ :sub:`m` (4 + K) + 3 and
C = 4 (K + 1) N\ :sub:`m`, and B\ :sub:`wbuf` = L + (N\ :sub:`e` - 1)
(5 (K + 1) + L) + (K + 1) (4 N\ :sub:`e` + 1) + 12. At the proof size these
are 97 and 68 cycles. The proofs check the tighter 48 and 40, which imply
them for the entries the depth reaches: an entry allocated up to cycle
N - B - 3, so only the first MSHR (cycle 5) and the first write-back entry
(cycle 4). ``mshr:reach`` and ``wbuf:reach`` show that the environments
allow a trace of the full depth. Copies with smaller bounds fail: mshr at 40
(depth 56, step 50) and 32 (depth 48, step 42, also under ``abc bmc3``), and
wbuf at 32 (depth 40, step 38), in an environment that the present one only
loosens. ``mshr:cover`` shows MSHRs freed after a failed R beat, a failed
awaited write and a failed write of the entry they were copied from, and
``wbuf:cover`` entries freed after a poisoned copy-in and a failed write.

Pooling engine rules
~~~~~~~~~~~~~~~~~~~~

The checkers ``bzt_pool_rob_rules`` and ``bzt_pool_grad_rules`` keep their
own copy of the ring or buffer, built from the unit's ports and decisions,
and compare the unit with it. ``pool_rob:prove`` and ``pool_grad:prove``
prove every rule below without a bound, by k-induction of depth 3, with the
ring at four slots and the buffer at its four rows. The two 3-cycle bounds
are unbounded proofs too, because an invariant bounds each wait counter by
the work left ahead of it. The ``.sby`` files flatten the design, map RAMs to
registers and map to gates before writing the model, so that the data bits
no assertion reads are dropped.

.. list-table:: Reorder ring and gradient buffer rules
   :header-rows: 1

   * - Rule
     - SVA name
   * - A slot is allocated at the ring's tail with an id inside the ring,
       only when free or in the cycle of its own free pulse, at most
       ``NumSlots`` held, and not in the cycle after ``rec_block_o``
     - ``PoolRobAllocFree``, ``PoolRobHeldInRing``, ``PoolRobRecordPortFree``
   * - A lookup response is taken only by a waiting lookup slot and an update
       response by a waiting update slot, one a cycle, and beats are written
       only into a waiting lookup slot
     - ``PoolRobTakeWaiting``, ``PoolRobUpdateTakeWaiting``,
       ``PoolRobOneTake``, ``PoolRobWriteWaiting``
   * - Rob's slot states agree with the copy, so no slot completes twice
     - ``PoolRobStatesAgree``
   * - Slots drain in ring order once complete, four beats in a row with the
       record, the bag's status so far and the lookup's data
     - ``PoolRobDrainInOrder``, ``PoolRobDrainBeats``
   * - A slot is freed after its last drain read, in the cycle of its fourth
       beat, with one ``slot_free_o`` pulse per drain
     - ``PoolRobFreeAfterDrain``, ``PoolRobFreePulse``
   * - ``row_err_o`` reports each drained slot's row error with its fields,
       in the cycle after the drain starts
     - ``PoolRobRowError``
   * - A complete head slot with output credits at hand drains within 3
       cycles
     - ``PoolRobDrainWithin``
   * - Output credits stay between zero and ``OutQueueBeats`` (20), and held
       plus spent make up that value
     - ``PoolRobCreditsInRange``, ``PoolRobCreditsCounted``
   * - The buffer takes no beat beyond its 16, and ``grad_rows_o`` counts the
       rows begun and not freed
     - ``PoolGradRoom``, ``PoolGradRowsReported``
   * - ``grad_present_o`` is high only while the next backward bag's row is
       whole and fewer than four bags wait for release
     - ``PoolGradPresentWhole``
   * - Rows are freed in order from the head, only for an unused release,
       after the bag's last entry and the last payload read of its last
       update, and within 3 cycles of the release
     - ``PoolGradFreeInOrder``, ``PoolGradFreeAfterRelease``,
       ``PoolGradFreeAfterBag``, ``PoolGradFreeAfterReads``,
       ``PoolGradFreeWithin``
   * - A payload read returns the beat the port gave for that row and beat
     - ``PoolGradReadData``

The checkers state three rules of the environment, which the harnesses
assume and the simulator checks: out returns an output credit only for a
beat spent (``PoolRobCreditReturnOwed``), issue takes a backward entry only
with ``grad_present_o`` high (``PoolGradTakenPresent``) and releases only a
bag whose last entry it took (``PoolGradReleaseForBag``). The harnesses also
assume reset in the first cycle only, issue allocating in ring order at most
one slot a cycle (also a cycle early, as the unit tests do), well-formed
records, free response beats, a tenant change only while issue holds no
slot, a gradient source that holds each beat and marks every fourth with
TLAST, and issue reading beats 0 to 3 of an update's row in the four cycles
after taking it. The checker invariants ``PoolRobRingWindow``,
``PoolRobHeldAgree`` and ``PoolRobWaitReady`` run in the simulator too, and
the harness invariants tie rob's and cmd's registers, bank queues and RAMs to
the checkers. They show that neither unit ever holds a second write in a
bank queue, although ``BankQueueDepth`` is 2.

The cover jobs reach, among others, a slot freed from a full ring, a head
waiting the full 3 cycles, a drain held for output credits, a tenant change
after traffic, a row freed from a full buffer and a release waiting 3
cycles. The rules are proved at four slots and four rows only, compare two
bits of each beat, cover a tenant change only while issue holds no slot, and
do not check ``rsp_err_o``. Copies of rob or cmd with a slot freed one beat early, the
drain reading the wrong slot, or a row freed without waiting for the reads
failed under ``abc bmc3`` at steps 6, 9 and 9.

Adagrad engine rules
~~~~~~~~~~~~~~~~~~~~

``bzt_ada_state_rules`` is bound to ``bzt_ada_state`` and
``bzt_ada_credit_rules`` to ``bzt_ada_issue``, which holds the upstream
response credit count. Their port lists are shared with
``formal/ada_state.sv`` and ``formal/ada_credit.sv``.

The state checker keeps a shadow of every state word: its value, its poison
bit and whether it is known. Every word is unknown after reset. A word
becomes known when a stepped update's result leaves on ``rate_o`` (poisoned
when the status is POISON), and a fence's words become known and clean at
the end of the cycle of its ``done_o``. In the cycle after each stepped
update picks m, the checker compares the pick with the shadow, unless the
word is unknown. The credit checker keeps a ledger, saturating at 1,023, of
the credits received at the tenant's bit of ``host_rsp_credit_i`` and not
yet granted on ``row_rsp_credit_o``, and drops from it what issue drops on a
tenant change. Own responses spend from issue's count but are not in the
ledger, so only issue's simulator assertion ``RspCreditsFromReceived``
checks that each is paid.

.. list-table:: Adagrad engine rules
   :header-rows: 1

   * - Rule
     - SVA name
   * - Every stepped update picks the poison bit of the last stepped update
       of its word or of the last fence that wrote it
     - ``AdaStatePoisonSeen``
   * - Every stepped update of a word not poisoned picks the value the last
       stepped update or fence wrote
     - ``AdaStateValueSeen``
   * - Issue spends a response credit only while it holds one, and holds at
       most 255
     - ``AdaRspCreditHeld``, ``AdaRspCreditsInRange``
   * - Every credit granted downstream was received and not granted before
     - ``AdaRspGrantReceived``
   * - Credits received and not granted cover those held and those spent on
       requests not yet granted
     - ``AdaRspCreditsCovered``
   * - At most one grant a cycle
     - ``AdaRspGrantOneHot``

The state checker states five rules of the environment, which the harness
assumes and the simulator checks: one update a frame
(``AdaStateAdmitSpacing``), no stepped update seven cycles behind another
(``AdaStatePortSpacing``), no stepped update from the cycle after a write
command's access cycle to the cycle after its ``done_o``
(``AdaStateFenceRespected``), one command at a time (``AdaStateCmdWhenFree``)
and a stepped word inside the store (``AdaStateAddrInStore``). The state
harness allows any spacing of four cycles or more but seven, G in cycle
A + 34 with a free value, and ``INIT``, ``READ`` and ``WRITE`` inside the
store. It takes the unit at ``StateRows`` 4 with the project's RAM wrapper
and the real ``bzt_fp_add``. The wrapper has no fault input, so poison comes
only from the store's contents, which are free until first written, and the
checker is bound with ``StoreFaults`` at 0. The credit harness takes issue
with two tenants and free flight entries, beats, readies and credits. The
harness invariants tie the unit's pipelines, slot ring, forwarding and RAM
words to the shadow and to the checker's pipeline of admissions, which the
harness binds two cycles longer (``Ages``).

``ada_state:cover`` reaches forwarding at distances 4, 5 and 6, a poisoned
read from the store, poison taken by forwarding, a known poisoned word picked
again, a read of a known word, a read after a fence, an ``INIT`` of two words
or more, a ``WRITE``, a fence waiting for updates in flight, an indirect read
and depth 42. ``ada_credit:cover`` reaches a request spending the last
credit, an own response, a grant with no credit left, a tenant change with a
grant owed, a full request slice and depth 16. On a copy of the RTL whose
forwarded pick drops the poison bit (design review finding A2),
``ada_state:prove`` passed the base case and failed the induction, so the
job failed. The state rules are proved at four state words only, the
indirect read is not checked against the shadow, and the saturation of the
credit count at 255 is proved safe but reached by no cover trace.

Deliberate faults
-----------------

``make mutants`` applies each one-line fault of ``dv/mutants.tsv`` (old text,
new text, class and test) to a copy of the tree under ``$(BUILD)/mutants`` and
runs its test on every seed of ``dv/tests.txt``. These faults are deliberate
test bugs and never reach the product. A fault is caught when a seed fails,
its cycle watchdog included. A fault that does not build, a run stopped at
the wall-clock limit and a survivor that ``dv/mutants_waived.txt`` does not
settle fail the target. CI runs the units of ``dv/mutant_units.txt``.

``scripts/mutants.py draw UNIT TEST`` draws the lines that a unit's share
lacks with ``shuf`` from a fixed random stream, half from control logic and
half from data, and applies the first operator of a fixed list that fits the
line. Assertions, simulation-only code and lines already drawn are never
drawn. Rows are only added, numbered after the highest. A row leaves only
when it no longer builds or its line is gone. A moved line is followed to
the nearest line of the same text, also into another file. M11 (ingress) and
M31 (pool_cmd) left because their lines moved into ``bzt_queued_bank`` in
another form, and their replacements M41 and M42 were drawn from that module
with ``--file rtl/bzt_queued_bank.sv``. M41 needs the ingress test's payload
buffer at eight tenants, the only place that fills a queue's second entry,
and is caught by the bank's assertion ``WriteInOrder``.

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
       and csr

In the release 1.1 CI run (commit 01a3de9) ``make mutants`` caught 50 of the
51 faults, and M16 (gradacc) is proved equivalent by
``scripts/mutant_equiv.sh M16``: the shift count is 5 bits wide, so a cast to
7 or 9 bits keeps its value. That run held 51 rows, and the table now holds
52.

Continuous integration
----------------------

CI runs ``.ci/run`` on the submitting machine (2 or 8 cores), which must end
within two hours. The script installs the Debian packages it misses, creates
a virtual environment in a temporary folder with NumPy and ml-dtypes, because
the system Python may refuse installs, and runs with an empty or unwritable
home folder. Every Python step runs under ``$(PYTHON)``. The checks run one
after the other, each printing its wall and CPU time::

    make lint test elab cases mutants formal coverage

``make test``, ``make mutants``, ``make formal`` and ``make coverage`` take
their parallel jobs from ``nproc``. ``make test`` leaves the runs of
``dv/coverage_runs.txt`` to ``make coverage``, so no seed runs twice, and
every other seed runs at its full length. No seed was moved out of CI, and
there is no ``make regress`` target.

For release 1.1, ``.ci/run`` ran from a clean clone of commit 01a3de9 with
an empty home folder on two otherwise unused cores (``taskset -c 0,1``).
During its first 25 minutes four layout runs used the other six cores. It
passed in 92 minutes, over the 75 minutes set for two cores and within CI's
limit. Every check passed: 381 runs of ``make test`` beside the three known
failures, 51 deliberate faults, 19 formal jobs and 13 coverage runs. Later
commits change only documents, except that the Adagrad engine's coverage
runs were chosen again on commit 208fd0e, where ``make coverage`` passed on
its own.

.. list-table:: ``.ci/run`` on 2 cores, commit 01a3de9 (CPU is user plus system)
   :header-rows: 1

   * - Check
     - Wall
     - CPU
   * - ``lint``
     - 60 s
     - 60 s
   * - ``test``
     - 2,904 s (381 runs)
     - 5,786 s
   * - ``elab``
     - 5 s
     - 4 s
   * - ``cases``
     - 17 s
     - 17 s
   * - ``mutants``
     - 113 s (51 faults)
     - 222 s
   * - ``formal``
     - 927 s (19 jobs)
     - 1,845 s
   * - ``coverage``
     - 1,496 s (5 builds, 13 runs)
     - 2,794 s
   * - total, with installs
     - 5,544 s (92 minutes)
     - about 10,750 s

The Adagrad engine's share is about 1,070 CPU seconds: 381 in its runs of
``make test``, 194 in its four formal jobs and 483 in its coverage build.
``mshr:check`` (596 s) holds one core for most of ``make formal``. Earlier
runs measured the cache alone at 47 minutes on two cores (commit a9d7ea1,
231 runs, 30 faults, 11 formal jobs, five coverage runs) and the cache with
the pooling engine at 20 minutes on an idle 8-core machine (commit 67990bd,
324 runs, 40 faults, 11 formal jobs, eight coverage runs).

Limits
------

These cases are not tested or not proved:

* Data errors are injected only into the flop model of the data RAMs. A
  build with RAM macros is not reached, and no other RAM (tags, fill
  buffers, write-back data, the Adagrad store after a word is written in
  the proof) is corrupted.
* Findings 17 and 18 and C1 and C2 of the implementation review are passed
  through by sweeps of two to eight cycles or reached by chance, not hit at
  an exact cycle. The sweep for C3 moves in single cycles counted from the
  host queue. A pause in response credits under an all-hit stream (C8) is
  not tested.
* ``tb_stress`` checks ``HITS`` and ``MISSES`` only against the
  specification's bounds and ``WB_BYTES`` only as a sum. ``tb_iso_hit_miss``
  and ``tb_iso_admission`` check them exactly on directed sequences, with
  ``ADMITS`` and ``REJECTS`` predicted only through a one-way mask and for
  misses read from HBM.
* No counter is taken to its wrap, which needs 2\ :sup:`32` events. The
  soonest, ``WB_BYTES``, needs 2\ :sup:`24` write-backs, about four hours of
  simulation. ``ERR_COUNT`` and ``ECC_CORRECTED`` of the Adagrad engine and
  the pooling engine's 32-bit counters do not saturate in any test.
* Aging is checked with the window written before the tenant's first
  lookup, and not with a sweep still running at the next window.
* In ``tb_iso_hit_miss`` a lookup of a row whose W beats left ahead of its
  AW is held to the row's B and read from HBM, which the Interface
  specification (section Where requests meet) allows. A lookup answered from
  the buffer before its write started is not reached.
* The write-back entries a tenant holds are not visible at the ports, and
  their bound from reads with AW held off is loose by two. The MSHR that a
  hit reserves is not visible either.
* ``STALLS`` is checked exactly only for a held payload and always-eligible
  heads, not for response-row or MSHR caps.
* No latency is bounded while another tenant has an operation in the data
  array, while the quiet tenant sends updates, during a maintenance walk, at
  other weights above 1, or while another tenant has reads and writes
  waiting. The AR term with writes waiting is checked in picks by the
  ``axim`` unit test. No memory that holds every burst open is run.

The limits of the proofs are given in section Formal checks.
