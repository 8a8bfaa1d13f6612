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
gives each tenant one table. Steps that several tests share are harness
tasks, so a change of timing is made in one place:

.. list-table:: Shared harness tasks
   :header-rows: 1

   * - Task
     - What it does
   * - ``drain``
     - waits until every request is answered, then 300 cycles (``settle``)
       for the retirements and writes that follow the last response
   * - ``read_counter``, ``expect_delta``
     - read a counter of a tenant, and fail when it moved by other than the
       expected amount since an earlier reading
   * - ``sum_counter``, ``clear_counters``, ``set_way_masks``
     - sum one counter over every tenant, clear every counter, and write one
       way mask to every tenant
   * - ``fixed_memory``
     - one fixed memory latency, with AR always ready and AW and W as well
       where the test writes back
   * - ``fill_every_way``
     - places a dirty row in every way of every set and waits for the fill
   * - ``key_of``
     - the key of a table's row as the reference model takes it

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

The test tells the model each port event in the cycle it happened. Within
one cycle the admissions come first, so that a register write or state
command in its access cycle applies to the requests admitted after it.

.. list-table:: Adagrad engine model calls
   :header-rows: 1

   * - Call
     - When
   * - ``reset()``
     - the engine, host and row server are reset
   * - ``write_register(addr, data, strobes)``
     - an APB write, in its wait cycle. Returns the expected ``PSLVERR``
   * - ``state_done()``
     - ``STATE_STATUS.busy`` falls
   * - ``take_request(req, first_cycle)``, ``take_payload_beat(tid, data)``
     - a handshake on the host request or payload port. Each returns the
       refusal that it logs
   * - ``admit()``
     - a pulse on ``host_req_credit_o``
   * - ``grant_response_credit()``, ``return_row_credits(requests, rows)``
     - credit pulses on ``host_rsp_credit_i`` and the row credit inputs
   * - ``row_response_beat(tid, data, last, user)``
     - a handshake on the row response port
   * - ``check_row_request``, ``check_row_payload_beat``,
       ``check_host_response_beat``, ``check_state_read``
     - an output to check
   * - ``corrupt_word(word, uncorrectable)``
     - a fault injected into a state word
   * - ``settle()``
     - every admitted update has made its state write, for example once
       ``STATUS.idle`` has been read
   * - ``counter()``, ``ecc_corrected``, ``err_status()``, ``err_row()``,
       ``irq()``, ``state_word()``
     - the expected registers and store

The harness gives the model, in each cycle, the admissions first (each at a
pulse of ``host_req_credit_o``), then a register write in its access cycle,
then the requests and payload beats taken in the cycle before, because the
engine counts its intake queue and payload rows in the cycle after the
handshake. Row requests, row payload beats, host response beats and row
response beats follow, and the credit pulses that the engine receives come
last, because the engine counts them in the next cycle. The harness itself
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
ml_dtypes, and each names its generator in its first lines. Run a generator
from the repository root, for example ``python3 dv/gen/gen_traces.py``.
``make cases`` runs every generator into the build folder and compares what
they write with ``dv/tests/cases/``.

.. list-table:: Generated files
   :header-rows: 1

   * - File
     - Generator
     - Contents
   * - ``fp_vectors.hex``
     - ``dv/gen/gen_traces.py``
     - FP32 and BF16 addition vectors (specials, subnormals, exact ties)
       with the NumPy float32 and ml_dtypes bfloat16 sums
   * - ``pay_fp32.hex``, ``pay_bf16.hex``
     - ``dv/gen/gen_traces.py``
     - 32 update payload rows in each format
   * - ``zipf_trace.hex``, ``zipf_image.hex``
     - ``dv/gen/gen_traces.py``
     - 3,000 requests with Zipf rows (exponent 1.2) over an FP32 table of
       4,096 rows, 15 percent updates, and the image of every updated row
       after accumulation in trace order
   * - ``scan_trace.hex``, ``scan_image.hex``
     - ``dv/gen/gen_traces.py``
     - 1,600 requests scanning 768 rows of a BF16 table with a hot set of 16
       rows that takes every update, and its image
   * - ``pool_mul.txt``
     - ``dv/pool/gen/gen_pool_cases.py``
     - 1,241 FP32 products: every pair of 27 special values, 64 halfway
       cases, 192 that underflow or overflow and 256 random pairs
   * - ``pool_narrow.txt``
     - ``dv/pool/gen/gen_pool_cases.py``
     - 263 roundings of FP32 to BF16: the special values, 96 ties, 12 values
       each near overflow, among the subnormals and among the NaNs, and 128
       random values
   * - ``pool_fwd.txt``
     - ``dv/pool/gen/gen_pool_cases.py``
     - 62 forward bags in FP32 and BF16 with weights, rows and pooled row:
       special values and weights, cancellation, opposite infinities,
       subnormals, ties, overflow, and random bags of 1 to 64 entries
   * - ``pool_bwd.txt``
     - ``dv/pool/gen/gen_pool_cases.py``
     - 52 backward payloads, each a weight and a gradient row with the
       payload row that results
   * - ``pool_sys_train.txt``, ``pool_sys_infer.txt``
     - ``dv/pool/gen/gen_pool_sys.py``
     - bag traces with Zipf rows (exponent 1.1) over three tables of tenant
       2, with every gradient row, pooled row and updated row: 320 bags (128
       backward, 8,316 entries, 774 rows updated) for training and 240
       forward bags (5,649 entries) for inference
   * - ``ada/ada_rate.txt``
     - ``dv/ada/gen/gen_ada_cases.py``
     - 2,624 factors with the square root and divisor: every special m with
       seven values of eps, every pair of 20 specials of lr and eps at
       m = +0, exact roots and quotients, quotients that tie below the
       normal range, and 1,800 random operands
   * - ``ada/ada_steps.txt``
     - ``dv/ada/gen/gen_ada_cases.py``
     - 68 stepped updates, half in each format, with every intermediate
       value (squares, each level of the sum, G, m, root, divisor, k,
       products, payload), including zeros, subnormals, infinities, NaN,
       overflowing squares or sums, m reaching infinity, NaN and negative m,
       a zero divisor, lr zero and payloads that overflow BF16
   * - ``ada/ada_seq.txt``
     - ``dv/ada/gen/gen_ada_cases.py``
     - three request sequences at 1,024 state words with 64 lookups and 129
       stepped, 46 raw, 61 out-of-range and 7 poisoned updates, shared
       words, settings, ``INIT`` and ``WRITE`` between requests and words
       made uncorrectable or given one bit in error, with every word's final
       value and the count of corrected words
   * - ``ada/ada_zipf_rows.txt``
     - ``dv/ada/gen/gen_ada_zipf.py``
     - 20,000 rows from a Zipf law of exponent 1.2 over 4,096 rows, half in
       each of two tables, mapped by a fixed permutation. It names 2,602
       rows, and the two hottest take 2,164 and 2,163 updates
   * - ``ada/ada_sys.txt``
     - ``dv/ada/gen/gen_ada_sys.py``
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

Every test draws its random choices from the seed, so a failing seed
repeats. ``make test`` starts one run a core (``TEST_JOBS``, from ``nproc``),
each on one thread (``SIM_RUN_OPT``), and prints each run as it ends with its
wall and CPU time. Every run compiles its own design, because every harness
test loads C code and the simulator shares a compile only between runs that
load none. The times go to ``build/test/times.txt``, and the next run starts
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
     - one tenant, each step drained before the next: 24 misses into free
       ways, two lookups of each, merged lookups and updates, 8 update hits,
       8 DECERRs, a row looked up 16 times against a newcomer looked up
       twice on one way, a dirty row evicted with AW held off for 2,000
       cycles and looked up, a flush, and at an MSHR cap of 1 a dirty row
       whose write fails on B while an update and a lookup wait (POISON, one
       ``WRITE`` event, the MSHR freed within 5,000 cycles). The counters
       change by exactly (``HITS``, ``MISSES``, ``ADMITS``, ``REJECTS``):
       misses (0, 24, 24, 0), hits (48, 0, 0, 0), merges (0, 2, 2, 0),
       update hits (8, 0, 0, 0), newcomer (15, 3, 1, 2), the dirty row's
       update miss (0, 1, 1, 0), newcomer over it and the lookup of the
       dirty row (0, 2, 1, 1). ``DECERRS`` +8, ``WB_BYTES`` +256 for the
       evicted row and +2,304 for the flush of 9 rows.
       ``MEASURE hit_miss_buffer_lookup_held_to_b`` reports whether the
       evicted row's lookup waited for its B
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
     - the Adagrad model against every case file bit for bit: each factor
       and each stepped update at every intermediate value, each sequence one
       request at a time with a ``READ`` after every ``WRITE`` and of every
       word at the end. Five faults the model must flag (a request sent past
       an own response before the responses ahead of it, an own response
       ahead of an earlier response, a payload beat with no update, an
       update admitted during a fence, a stepped update of an unknown word),
       and responses out of request order, an own response behind them, a
       stray and a POISON response to a stepped update that must pass
   * - ``ada_rate`` (1, 2, 3)
     - ``bzt_ada_rate`` with the side band (``AdaSideW`` bits). Every triple
       of 20 special values of m, lr and eps, 192 quotients that tie below
       the normal range, 4,000 exact roots and quotients, 4,000 roots and
       4,000 quotients within 2\ :sup:`-12` ulp of a tie (the C routine
       first checked to round each away from it), 100,000 random roots one a
       cycle and 100,000 random quotients with gaps, and a reset with inputs
       in flight. Half the random roots and every near-tie root take
       lr = sqrt(m) x 2\ :sup:`j`, so a root one unit off shows in k. Every
       k bit for bit, ``valid_o`` exactly ``RateLatency`` (33) cycles after
       ``valid_i``, nothing from an idle unit or from inputs in flight at a
       reset
   * - ``ada_state`` (1, 2, 3), ``ada_state_macros`` (1, 2),
       ``ada_state_full`` (1)
     - ``bzt_ada_state`` with 1,024 words in flops, 4,096 words on two
       ``fakeram7_2048x39`` models, and 262,144 words in flops. Stepped
       updates at every spacing from 4 to 16 cycles but 7, on one or two
       words, clean, correctable or poisoned, 24 fenced ``INIT`` or ``WRITE``
       commands, ``READ`` under traffic, 6,000 random updates with flips,
       and six resets in mid-traffic with an ``INIT`` and a raw update in the
       first cycle after each. Every output against a model that adds G in
       admission order, a ``READ`` returning a state between the last one
       written before the command and the last one started, and each
       command ending within ``FenceDrainCycles`` + n cycles (seven for a
       ``READ``)
   * - ``ada_intake`` (1, 2, 3)
     - ``bzt_ada_intake`` at full size against a cycle model of its rules:
       twelve rounds of 20,000 cycles with their own rates, payloads up to
       three rows ahead, other tenants' traffic and requests beyond the
       credits, csr changes under traffic, held pops, held scale, fences and
       a cleared enable, and two resets a round with a request and a beat in
       the first cycle after each. After each round the host holds every
       credit again and a lone lookup returns its credit three cycles after
       it is presented. The tenant changes after rounds 1, 4, 7 and 10, and a
       run fails if any of 18 listed cases is never reached
   * - ``ada_lanes`` (1, 2, 3)
     - ``bzt_ada_norm`` and ``bzt_ada_scale`` side by side with models of
       the gradient buffer and the payload queue. The 68 cases of
       ``ada_steps.txt``, the 20 specials in every position and format, 30
       BF16 rows whose products round to infinity, 200 rows and an update a
       frame at full rate, 2,500 random rows and updates (60% stepped, 20%
       raw, 10% POISON, 10% DECERR) with all 40 places and 16 queue places
       filled, and a reset. Each G bit for bit 32 cycles after beat 0, each
       payload beat against -(k x g), a payload beat in every cycle of the
       full-rate window, a minimum count of each special class
   * - ``ada_csr`` (1, 2, 3), ``ada_csr_layout`` (1, 2)
     - ``bzt_ada_csr`` through an APB master against a cycle model of the
       register map, with the header over DPI (``ada_regs_dpi.c``): reset
       values, every field, ``PSLVERR`` cases, region checks, tenant writes
       refused by each idle input, state commands, counters, every error
       code and pair of links, and 20,000 random accesses with 20 resets.
       A run fails if the random part never refuses a tenant write, takes
       one, overflows the log, refuses a region or a command, takes each op,
       or clears the log in the cycle of an event
   * - ``ada_issue`` (1, 2, 3)
     - ``bzt_ada_issue`` and ``bzt_ada_rsp`` at full size, with a row server
       that answers out of order, other tenants' responses and updates
       answered before their payload. Phases of about 6,000 cycles: random,
       backpressure, slow ports and credits, scarce response credits, own
       responses, full rate (a payload beat in at least 95 percent of
       cycles), a full flight queue, strays, saturated credits, two tenant
       changes and two resets. Request and payload order, credit counts
       exactly (saturation at 255 and the clear on a tenant change), every
       host beat in order, ``ROW_POISON``, ``ROW_DECERR`` and ``RSP_STRAY``
       no earlier than two cycles after the last row beat, and a lone lookup
       and a lone raw update on the row port two cycles after their flight
       entry and beat 0. A run fails if any of 18 listed cases is never
       reached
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
     - every register after reset, refused writes and unlisted offsets,
       lookups, stepped updates of both formats back to back and two of one
       row at every spacing from 0 to 24 cycles, shared state words, zero,
       subnormal and overflowing gradients, raw NaN patterns, rows past the
       region, an uncorrectable word stepped at spacings 0 to 16 and
       rewritten, a corrected word, row-server errors, state commands with a
       command refused while an ``INIT`` walks (``STATUS.fence`` set), each
       error code logged first after a clear, other tenants' traffic,
       requests and payloads beyond the credits, responses while none is
       owed (engine idle), credits returned 200 cycles late, ``TENANT``
       writes, and 300 response credits of which 255 are held. ``irq_o``
       follows ``IRQ_STATUS`` and ``IRQ_ENABLE``
   * - ``ada_stress`` (1, 2, 3), ``ada_stress_layout`` (1, 2)
     - eight rounds of 1,500 requests over twelve tables at random host
       rates, response credit limits 2 to 128, payloads up to three rows
       ahead, row-server latency 20 to 400, readies down to 40%, credits up
       to 40 cycles late, up to 3% each of POISON and DECERR, and one round
       in four at full rate. ``LR``, ``EPS``, table settings and state
       commands change under traffic, words get bit errors, ``TENANT`` is
       written while busy and ``CTRL.enable`` is cleared for up to 600
       cycles. Every stepped word is read back at the end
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

Cover points
------------

The cover points of the test plan are covergroups in ``dv/tb/bzt_cover.sv``.
The module is bound into the harness by the coverage build only, and samples
the ports of the block and, where a point is internal, the unit interfaces
named in the Microarchitecture page and a few registers of the sketch unit.
Each group is built at the first clock edge of the harness that runs, and
its bins are read from the coverage data by the report of ``make coverage``
(Verilator's ``get_coverage()`` returns 0). The groups are members of a
class that each bound instance builds, because Verilator samples a group
declared in a module with several instances from the variables of one
instance only, and a shared build holds one instance per test. In the data
a bin is named ``__vlAnonCG_<group>.<point>.<bin>``. The bins of ``reset_cg`` take
the reads, writes and responses outstanding at the last clock edge before
reset asserts, because a test clears the model's requests just before it
asserts reset. The model also prints, at the end of every test, the requests
answered by opcode and status and the number of per-row order checks made.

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
     - ``tb_perf_update_miss``, ``tb_fill_error``, ``tb_quota_caps``
   * - ``maint_cg``
     - flush and invalidate of a table, a tenant and all, poison clear of a
       table and of all, a refused command, a command under traffic
     - APB writes of ``MAINT_CMD`` and ``POISON_CLEAR`` with all strobes set
     - ``tb_maint``, ``tb_fill_error``, ``tb_model_cases``, ``tb_decerr``,
       stress test
   * - ``error_cg``
     - SLVERR and DECERR on R and on B
     - memory port
     - ``tb_fill_error``, ``tb_model_cases``
   * - ``error_log_cg``
     - every error code
     - error events into csr
     - ``tb_fill_error``, ``tb_data_errors``, ``tb_credit_errors``, stress
       test
   * - ``uncorrectable_cg``
     - uncorrectable word read by a lookup hit, an update hit and a
       write-back
     - data array completions and the write-suppressed event
     - backdoor tests of uncorrectable words
   * - ``quota_cg``
     - a tenant holding exactly its cap of response rows, MSHRs and
       write-back entries
     - quota counters of egress, mshr and wbuf
     - ``tb_iso_quota``, ``tb_iso_stall``, ``tb_quota_caps``,
       ``tb_credit_errors``
   * - ``aging_cg``
     - end of an aging window, start of a sweep, a lookup of the tenant
       whose region is being swept
     - sketch epoch and sweep registers
     - ``tb_perf_isolation``
   * - ``reset_cg``
     - reset with reads, writes or responses outstanding, and a request in
       the first cycle after reset
     - reset, memory port and reference model
     - ``tb_reset``, ``tb_reset_writes``, stress test

The pooling engine's cover points are covergroups in
``dv/pool/tb/bzt_pool_cover.sv``, written in the same way: a class of groups
in ``bzt_pool_cover_pkg``, built at the first clock edge by a module that the
coverage build binds into the engine's harness (``tb_pool_top``). Their
names begin with ``pool_``. They sample the engine's ports only. From the APB
port the module keeps the ``TENANT``, ``CTRL``, ``FORMAT_LO`` and
``FORMAT_HI`` values written, and from the row port the requests presented
and not answered by tag, the request and payload credits held, and the
response it follows, by the rules of the Pooling engine interface
specification (sections Responses and Index entries and bags). An event that
lasts several cycles, such as a full ring, is sampled in its first cycle.

.. list-table:: Pooling engine covergroups
   :header-rows: 1

   * - Group
     - Bins
     - Sampled from
   * - ``pool_bag_cg``
     - bag size (one empty entry, one entry, 2 to 8 entries, 9 to 64, over
       64) x direction x format of the bag's first entry
     - index entry with TLAST
   * - ``pool_status_cg``
     - direction x status (OKAY, POISON, DECERR)
     - last output beat of a bag, from TUSER
   * - ``pool_entry_cg``
     - lookup, update, an empty bag, an empty entry in a longer bag, and
       entries refused as ``FORMAT``, ``DIRECTION`` and ``BACKWARD``
     - every index entry taken
   * - ``pool_flow_cg``
     - a full ring (``NumSlots`` requests presented and not answered), the
       output's backpressure reaching issue, a full gradient buffer, and a
       gradient row completed before its bag's first entry, between its
       bag's entries or after its last
     - row port, output, index and gradient ports
   * - ``pool_tenant_cg``
     - a ``TENANT`` write that changes the tenant, one that writes the same
       tenant, one refused, and one with partial strobes
     - access cycle of a ``TENANT`` write
   * - ``pool_response_cg``
     - a response taken with status OKAY, POISON, DECERR or 3, one dropped as
       ``RSP_TAG``, ``RSP_OPCODE``, too short or too long, a response of
       another tenant, and a response under way ended by a tenant change
     - response port
   * - ``pool_reset_cg``
     - reset with requests not answered, with a payload half sent and with an
       output beat waiting, and an APB setup, index entry, gradient beat,
       response beat and credit pulse in the first cycle after reset
     - reset and the ports in the first cycle after it

The output's backpressure reaches issue in a cycle in which the output has
been stalled and no request has been presented for 32 cycles, while
``CTRL.enable`` is set, an entry waits on the index port, a request credit
and, in the training top, a payload credit are held, and every backward bag
taken has its gradient row. Issue is then stopped by a full ring, which the
output holds. A gradient row counts as before its bag when its last beat is
taken before the bag's first entry, and as after its bag when all the bag's
entries were taken first.

The Adagrad engine's cover points are covergroups in
``dv/ada/tb/bzt_ada_cover.sv``, in the same form: a class of groups in
``bzt_ada_cover_pkg``, built at the first clock edge by a module that the
coverage build binds into ``tb_ada_top``. Their names begin with ``ada_``,
and they sample the engine's ports and its registers as APB writes and reads
show them. From the APB port the module keeps ``TENANT`` and each table's
``TABLE_CTRL``, ``TABLE_STATE_BASE`` and ``TABLE_STATE_ROWS`` as written and
taken. From the host ports it keeps the intake queue by the rules of the
Adagrad engine interface specification (section Requests and credits): the
credit pulses of a cycle are counted before the requests taken in the cycle
before, and a request of another tenant or one that finds 16 requests queued
is refused. Each pulse of ``host_req_credit_o`` admits the head of that queue
with the table settings in force, and the admitted request stays in a flight
list until it is taken on the row request port or answered by the engine.

.. list-table:: Adagrad engine covergroups
   :header-rows: 1

   * - Group
     - Bins
     - Sampled from
   * - ``ada_update_cg``
     - table format x Adagrad or raw table
     - every update admitted
   * - ``ada_region_cg``
     - table format x the row's place in its state region (row 0, the last
       row, a row between, a row at or above the state row count)
     - every update of an Adagrad table admitted
   * - ``ada_request_cg``
     - lookup, stepped update and raw update
     - row request handshake
   * - ``ada_state_cg``
     - ``INIT``, ``WRITE`` and ``READ`` taken, an ``INIT`` or ``WRITE`` taken
       within 38 cycles of the admission of a stepped update, and an own
       POISON to an update whose poisoned state came from the store or from
       the update before
     - ``STATE_CMD`` writes, host response port
   * - ``ada_response_cg``
     - own DECERR, own POISON, and POISON and DECERR (or status 3) from the
       row server to a stepped update
     - host and row response ports
   * - ``ada_flow_cg``
     - a full intake queue (16 requests), a full gradient buffer (48 rows),
       a full flight queue (64 requests), and no downstream request credit
       or no payload credit while a request or update waits to be sent
     - host and row ports
   * - ``ada_register_cg``
     - a ``TENANT`` write refused with ``PSLVERR``, and a
       ``TABLE_STATE_BASE`` or ``TABLE_STATE_ROWS`` write refused
     - APB access cycle of writes with all strobes set
   * - ``ada_error_log_cg``
     - each of the ten codes
     - ``ERR_STATUS`` reads with the valid bit set

An update takes its state from the update before it when the last stepped
update admitted before it is of the same word and was admitted at most seven
cycles earlier, so that its state write comes after this update's read. An
own response is a last beat on the host response port with status POISON or
DECERR whose tag is that of an update admitted and not yet sent downstream.
A row server error counts for a stepped update when the last request sent
with its tag was one. The ports do not show when scale frees a place, so the
gradient buffer counts the payload rows held before admission and the
updates admitted whose payload has not left the row payload port or that the
engine has not answered. This count can exceed the engine's own by the rows
waiting in its payload queue and slice, so the bin shows that 48 rows were
in the engine or behind it, not that no place was free. The flight queue
likewise counts a request until its handshake, the two entries of the
request slice included. An event that lasts several cycles is sampled in its
first cycle. The error log keeps only the first event after a clear, so a
code is sampled only where a test clears the log before the event and reads
it after.

Coverage
--------

``make coverage`` runs the tests of ``dv/tests.txt`` under Verilator with
line, branch and covergroup coverage, merges the data with
``verilator_coverage``, and prints the line and branch figures of each unit
of ``rtl/`` and the hits of every cover bin. Only the RTL is instrumented for
lines and branches: ``dv/coverage.vlt`` turns that coverage off for the
testbench, model and checker files, and the covergroups of
``dv/tb/bzt_cover.sv``, ``dv/pool/tb/bzt_pool_cover.sv`` and
``dv/ada/tb/bzt_ada_cover.sv`` are counted all the same. The figures count points as
Verilator places them (a block of statements is one line point, and each arm
of an ``if`` or ``case`` is one branch point). A point counts as hit when any
test hit it in any build, at any size and in either variant, unit tests
included. The ``gradacc`` unit holds ``bzt_fp_add`` beside the
accumulator, and the ``shared`` unit the packages, ``bzt_quota``,
``bzt_ram_sp`` and ``bzt_queued_bank``. The pooling engine's units are
``pool_csr``, ``pool_cmd``
(``bzt_pool_cmd`` and ``bzt_pool_cmd_grad``), ``pool_issue``, ``pool_scale``,
``pool_lanes`` (``bzt_fp_mul`` and ``bzt_fp_narrow``), ``pool_rob``,
``pool_mac`` and ``pool_out``. Its two tops and ``bzt_pool_core`` only
connect the units and hold no line or branch point, so they form no unit.
The Adagrad engine's units are ``ada_csr``, ``ada_intake`` (``bzt_ada_intake``
and ``bzt_ada_intake_buffer``), ``ada_norm``, ``ada_state``, ``ada_rate``,
``ada_scale``, ``ada_issue`` and ``ada_rsp``, and its top and
``bzt_ada_core`` hold no point either. The shared leaves that the engine
instantiates count in the units that already hold them (``bzt_fp_add`` in
gradacc, ``bzt_fp_mul`` and ``bzt_fp_narrow`` in pool_lanes, the SECDED
coder in dataarr, ``bzt_reg_slice`` in ports, the RAM and bank queue in
shared). A point that appears in a file of no unit fails the report until a
unit is added for it.

The target fails when the line or branch total is below 90 percent, when a
cover bin is not hit, when a covergroup of a harness's cover point file
(``dv/tb/bzt_cover.sv``, ``dv/pool/tb/bzt_pool_cover.sv`` or
``dv/ada/tb/bzt_ada_cover.sv``) has no bins in the data because no run built
that harness, when a test fails that is not listed in
``dv/known_failures.txt``, when a build fails, when a data file is missing or
cannot be read, when a unit has no points at all, or when a file of the
pooling engine (``rtl/bzt_pool_*.sv`` and the lanes ``bzt_fp_mul`` and
``bzt_fp_narrow``) or of the Adagrad engine (``rtl/bzt_ada_*.sv``) is below
90 percent of its own lines or branches. Each of these was made
to happen once and failed the target: a build command that fails, a test with
a planted ``$error`` in a copy of the tree, a data file removed before a
report, a report of ``tb_review_rmw`` alone (88.7 percent of branches), and
a report of part of the tests with bins not hit. The merged
data is left in ``build/coverage/merged.dat``, the annotated sources in
``build/coverage/annotated`` (``%000000`` marks a point never hit), and every
point and bin not hit in ``build/coverage/gaps.txt``.

By default, which is what CI runs, ``make coverage`` makes the runs listed
in ``dv/coverage_runs.txt`` (see Choosing the coverage runs). In CI these
runs are made only here: ``make test TEST_ARGS=--leave-coverage-runs``
leaves them out, and a run that fails here fails the check as it would fail
``make test``. They run under Verilator, from a random value in every
register, instead of in the simulator of ``make test``. Every other seed of
CI runs in the simulator, which runs the same test several times faster
(``perf_isolation`` took 94 CPU seconds there and 1,172 under coverage).
``COVERAGE_ARGS=--candidates`` runs every entry on its first seed, and
``COVERAGE_ARGS=--all`` runs every entry on every seed. The candidates leave
out an entry whose file list has ``_layout`` in its name when another entry
runs the same test module from a file list without it. In ``dv/tests.txt``
that leaves out 47 entries, the cache's 37 and ten of the pooling engine
(the five review entries, ``pool_rows``, ``pool_stress``,
``pool_first_cycle``, ``pool_tenant_cut`` and ``pool_grad_between`` at the
layout size), and gives 170 candidate runs with ``ref_fp_self`` skipped
(below). The rule goes by the file list's name, not by the size, so
layout-size entries whose list is named otherwise are candidates:
``pool_rob_layout``, ``pool_rob_tenant_cut_layout`` and
``pool_chain_layout`` (``dv/pool/rob/layout.f`` and
``dv/pool/chain/layout.f``), the Adagrad engine's four harness entries at
the layout size (``dv/ada/tb/layout.f``), and the unit entries whose list is
the full-size one, such as ``csr_layout``. The self-test of the rounding
routine (``ref_fp_self``) is skipped, because its file list holds no RTL.

Choosing the coverage runs
~~~~~~~~~~~~~~~~~~~~~~~~~~

The list is written by ``dv/coverage.py --select`` from the data of a
``--candidates`` run, which keeps the data file of every run and the wall
and CPU time of every build and run (``times.txt`` and ``builds.txt`` in
the build folder)::

    make coverage COVERAGE_ARGS=--candidates
    make coverage COVERAGE_ARGS=--select

The selection counts the line and branch points of ``rtl/`` that each run
holds and hits, with the waived points left out, and the bins that it hits.
It takes runs one at a time, each time the run that adds the most per CPU
second, where a run whose build is not yet taken also pays for that build.
It first takes runs until every bin that any candidate hit is hit, then
until lines and branches both reach 95 percent of the points of all
candidates. The five points above the target of 90 percent leave room for
changes of the RTL. It then drops every run that the later runs made
redundant, the costliest first. Because the unit builds are cheap but
together cost more than one harness build, and most points are reached from
the harness anyway, this keeps the harness builds whose tests alone hit a
bin and leaves out every unit build.

The cache's runs of the list were first chosen on the working tree of
commit b894438 from 69 of the 90 candidate runs. The other 21 were left out
to save time, since the four of them timed in the coverage of earlier CI
runs took 8 to 20 minutes each: ``perf_isolation``,
``top_stress_order``, ``top_stress_infer``, ``top_stress_error_count``,
``top_stress_caps``, the three ``axi_r_stress`` entries at full size,
``axi_r_stress_infer_step`` and the twelve ``axi_r_iso`` entries at full
size. ``top_stress`` seed 1 was measured in a later run. The cache's runs
were chosen again on commit 08c1f30 from all 90 candidate runs, these 21
included, and the selection took the same five runs. The figures that
follow are those of the first selection. The 69 runs hold
668 line and 1,246 branch points and hit all 86 bins. The CPU times of the
``train.f``, ``train_directed.f`` and isolation builds were measured on two
idle cores in builds of the selected tests (447, 646 and 301 s). The other
builds were measured only in the candidate runs, which shared the machine
with other work at a load of 15 to 30, and for the inference, stub and
other harness builds the figure is the build's wall time times its
processes. The selection took these runs:

.. list-table:: Runs of ``dv/coverage_runs.txt``, in the order taken
   :header-rows: 1

   * - Run
     - Build
     - Lines after it
     - Branches after it
     - Bins after it
   * - ``top_stress`` seed 1
     - ``train.f``
     - 99.9%
     - 97.2%
     - 77 of 86
   * - ``top_decerr`` seed 1
     - ``train.f``
     - 99.9%
     - 97.3%
     - 78
   * - ``top_credit_errors`` seed 1
     - ``train.f``
     - 99.9%
     - 97.8%
     - 80
   * - ``top_reset_writes`` seed 1
     - ``train.f``
     - 99.9%
     - 97.8%
     - 81
   * - ``top_data_errors`` seed 1
     - ``train_directed.f``
     - 99.9%
     - 98.7%
     - 86

``tb_data_errors`` is the only test that hits the uncorrectable word under
an update hit and in a write-back, and the full poison store share, and it
needs the backdoor of ``train_directed.f``. Without ``top_stress`` seed 1
the selection took nine runs in three builds, the isolation build among
them for three aging bins, and two bins (a write answered DECERR and an
invalidate of a tenant) were hit by no measured candidate. One
``top_stress`` run hits 77 of the 86 bins, those three and these two
included.

To choose again after a change of the RTL or the tests, run the candidates
and select from their data. A test named in ``TESTS`` limits both steps to
those tests, as was done here::

    make coverage COVERAGE_ARGS=--candidates TESTS="..."
    make coverage COVERAGE_ARGS=--select TESTS="..."

The selection stops with an error when a candidate run has no data file or
no time.

The pooling engine's runs were chosen the same way and added to the list
without changing the five runs above. ``--add`` keeps the listed runs of
every test that the patterns leave out and replaces those of the tests they
name, under a heading of their own. ``--file-goal`` makes the selection go on
until each file that matches ``--file-pattern`` reaches that percent of its
lines and branches among the candidates' points, after the bins and the
total goal::

    make coverage COVERAGE_ARGS=--candidates TESTS='pool_*'
    make coverage COVERAGE_ARGS="--select --add --file-goal 90 --file-pattern 'rtl/bzt_pool_*'" TESTS="..."

where ``TESTS`` names the candidate tests that have data.

The first selection, before the engine had cover points, took its
candidates from the first seeds of the 34 engine entries that then built in
Verilator. The three ``pool_issue`` entries stopped in Verilator 5.052 with
an internal error (``V3Premit``) on a testbench line that copied an element
of an associative array of unpacked arrays into another associative array.
The testbench now holds each gradient row as a packed array of beats, and
the three entries build and pass under ``make verilate``, but no selection
has been made with them. The 34 candidates hold 170 line and 416 branch
points, and the selection chose ``pool_review_p3``, ``pool_csr_infer`` and
``pool_rob``, which hit 99.4 percent of those lines and 98.3 percent of
those branches.

Once the engine's covergroups were bound into its harness, the engine's
section was chosen again from 15 candidates: the three runs above, and the
first seeds of ``pool_rows``, ``pool_stress``, ``pool_first_cycle``,
``pool_tenant_cut``, ``pool_grad_between``, ``pool_reset`` and
``pool_perf_fwd_slow`` in the training harness and of ``pool_rows_infer``,
``pool_stress_infer``, ``pool_first_cycle_infer``, ``pool_tenant_cut_infer``
and ``pool_reset_infer`` in the inference harness. They ran in two
``--candidates`` runs, one build of two compiler processes and two runs at a
time, on cores shared with other work (load 16 to 28), whose data, run times
and build times were then put in one build folder for ``--select``. Every
run passed. The candidates hold the same 170 line and 416 branch points and
hit all 75 bins of the engine. The selection took five runs of the
inference harness for its bins and lines, then ``pool_stress``,
``pool_reset`` (a reset with a payload half sent) and ``pool_perf_fwd_slow``
(the only candidate with a full ring of requests) of the training harness,
and dropped ``pool_stress_infer`` and ``pool_reset_infer``, which the later
runs made redundant. The six runs left, in two builds, cost 1,280 CPU
seconds in the candidate runs, hit all 75 bins, 170 of 170 line points and
413 of 416 branch points, and replace the three runs of the first
selection:

.. list-table:: Pooling engine runs of ``dv/coverage_runs.txt``
   :header-rows: 1

   * - Run
     - Build
     - Build CPU
     - Run CPU
   * - ``pool_rows_infer``, ``pool_first_cycle_infer`` and
       ``pool_tenant_cut_infer`` seed 1
     - ``dv/pool/tb/infer.f``, full-size inference top
     - 312 s
     - 1, 3 and 2 s
   * - ``pool_stress``, ``pool_reset`` and ``pool_perf_fwd_slow`` seed 1
     - ``dv/pool/tb/train.f``, full-size training top
     - 937 s
     - 8, 1 and 17 s

The training harness build is the largest of the engine's and took three
times the inference build's CPU time at that load. The unit builds of the
first selection took 61 to 158 CPU seconds each in the same runs.

The Adagrad engine's section was chosen in the same way, once its
covergroups were bound into ``tb_ada_top``, and replaced its former three
runs (``ada_issue``, ``ada_rate`` and ``ada_smoke_full``, chosen before the
top-level tests and their cover points existed). The candidates were the
first seeds of every engine entry that builds under Verilator: the nine unit
entries, ``ada_smoke`` and ``ada_smoke_full``, and the twelve harness
entries, ``ada_rows``, ``ada_stress``, ``ada_fence``, ``ada_reset``,
``ada_perf_update``, ``ada_perf_hot``, ``ada_latency_lookup`` and
``ada_latency_update`` in the full-size harness build and the four
layout-size entries in the layout build. The layout entries are candidates
because the rule that leaves out layout-size entries looks for ``_layout``
in the file list's name, and the engine's list is ``dv/ada/tb/layout.f``.
``ada_rsp_stray`` was not in the tree on which the candidates ran, so it is
not among them.
``ada_ref_self`` is no candidate: its build stops in the C++ compiler, where
Verilator 5.052 has no string conversion for a queue of the model's event
structs, and its file list holds only the packages of ``rtl/``, which carry
no point. The unit candidates ran in one ``--candidates`` run and the
harness candidates in another, with one and two builds of three compiler
processes at a time on cores shared with other work (load 20 to 38). Every
run passed. Their data, run times and build times were put in one build
folder for ``--select``::

    make coverage COVERAGE_ARGS="--select --add --file-goal 90 --file-pattern 'rtl/bzt_ada_*'" TESTS="..."

The 23 candidates hold 284 line and 602 branch points and hit all 52 bins of
the engine. This first selection, since made again (section Coverage
results), took ``ada_rows_layout`` seed 1, which alone hits
49 bins, and then ``ada_reset_layout`` seed 1 for the other three, both in
the layout harness build, which met the total and the file goals without a
further run:

.. list-table:: Adagrad engine runs of ``dv/coverage_runs.txt``
   :header-rows: 1

   * - Run
     - Lines after it
     - Branches after it
     - Bins after it
   * - ``ada_rows_layout`` seed 1
     - 95.1%
     - 96.0%
     - 49 of 52
   * - ``ada_reset_layout`` seed 1
     - 95.4%
     - 98.5%
     - 52

In the candidate runs the layout harness build took 690 CPU seconds and the
full-size harness build 721, and the two runs 3.9 and 7.3 CPU seconds, so
the engine's section costs about 701 CPU seconds there. Against the
candidates' points the two runs hit at least 92.7 percent of the lines and
95.7 percent of the branches of each engine file (the lowest is
``bzt_ada_rate``, 38 of 41 lines and 44 of 46 branches). The full-size
harness build is not in the list, so ``make coverage`` counts the engine as
built at the layout size, and the full-size entries run in the simulator of
``make test`` only.

Builds
~~~~~~

The harness tests of one file list share one build. The script writes a
top (``tb_shared``) that holds one harness and every test module of the
list, and defines ``BZT_SHARED_HARNESS`` (see Testbench). Each run passes
``+test=tb_<name>``, so one binary runs every test and seed of its list. A
build holds only the tests of the run, so the default run has five builds:
``train.f`` with ``tb_stress``, ``tb_decerr``, ``tb_credit_errors`` and
``tb_reset_writes``, ``tb_data_errors`` alone from ``train_directed.f``,
which needs no shared top, the pooling engine's inference and training
harnesses with three tests each, and the Adagrad engine's layout-size
harness (``dv/ada/tb/layout.f``) with ``tb_ada_rows`` and ``tb_ada_reset``. A unit test keeps a build of its own, because
its module instantiates its own unit. The file list and the top of each
shared build are left in its folder under ``build/coverage/obj``.

One harness per build matters because Verilator gives every instance of the
block its own code. A binary with six tests that each held a harness had six
copies of the block's C++. One with 39 such tests took over 6 GB and 10 CPU
minutes in Verilator's front end and emitted the harness's code once per
test, and it was stopped before it compiled. The tests that do not run still
see the shared harness's clock, so their monitors count into their own
variables. The stress test checks the running test's name before it checks
the addresses or the progress of the traffic.

A run in a shared build takes more CPU time than in a build of its own test,
and more the more tests the build holds. In the profile of the larger build,
part of the block's logic runs in Verilator's active region, which the tests'
references into the harness and the block probably cause. ``tb_reset`` took
about 2.5 CPU seconds in its own build, 3.5 in the ``train.f`` build and 5.5 in one build of ``train.f``, ``isolation.f`` and
``train_directed.f``, where ``tb_shares`` took 51 against 35 in the
``train.f`` build. The file lists are therefore not merged. In a ``train.f``
build of eight tests, ``top_stress`` seed 1 took 85 CPU seconds, about as
long as in the simulator (90), while the stress runs of the 34-test build
of earlier CI runs took 460 s and more.

The C++ of a harness build is compiled at ``-O1`` with functions split at
200 statements (``--output-split-cfuncs 200``) in 12 pieces
(``--output-groups 12``). A full-size build of ``tb_rows`` alone then takes
161 CPU seconds, against 377 unsplit at ``-O1``, and runs as fast. At ``-O0``
the same build took 115 CPU seconds, but its test ran five times slower.
One build of the tests of ``train.f``, ``isolation.f`` and
``train_directed.f`` holds about 200 MB of C++ and took 2,319 CPU seconds in
12 pieces, against 2,355 in three, where each compiler took up to 3 GB. The
``train.f`` build alone took 798 CPU seconds. These settings were not
measured again for the two builds of the default run. By the figures of
``tb_rows``, ``-O0`` would save about a third of each build (150 and 210 CPU
seconds) and make its runs five times slower (about 370 and 200 CPU seconds
more), so ``-O1`` stays. Each model runs on one thread, because the runs go
in parallel one a core.

Unit tests run for seconds, so their builds are compiled at ``-O0`` and are
not split. With split functions the tagpipe unit test lost part of the
stimulus struct local to one of its tasks and failed in that build alone,
while it passes unsplit and in the simulator of ``make test``. The harness
tests compare every response with the reference model, so a lost stimulus
there shows as a failure. Set ``COVERAGE_CFLAGS``, ``COVERAGE_UNIT_CFLAGS``,
``COVERAGE_SPLIT`` and ``COVERAGE_GROUPS`` to change these. Where ccache is
installed, the builds share one compile of Verilator's runtime library
(cache in ``build/coverage/ccache``). CI installs it.

``COVERAGE_JOBS`` builds run at a time (one for every four cores), each with
``COVERAGE_THREADS`` compiler processes (the cores shared among the builds),
and ``COVERAGE_RUNS`` test runs (one a core) go on beside them. The builds
that feed the most runs start first, and the runs of a build start in the
order of their times in ``build/test/times.txt``, the longest first. In CI,
where ``make test`` leaves these seeds out, a run takes the time of its
test's longest other seed, and a test with one seed, mostly a long
measurement, starts before the others.

Waivers
~~~~~~~

A point is left out of the figures only when no passing run of a shipped
build can reach it, or when Verilator cannot count it. Each such waiver
stands in ``dv/coverage_waivers.txt`` with its reason, and the report prints
how many points each waiver removed and how many of those were hit. A waiver
names a source line, so the other arm of a waived branch, which may be hit,
is left out with it.

.. list-table:: Waived points
   :header-rows: 1

   * - Points
     - Reason
   * - function ``place_mask`` of ``bzt_csr`` (one line and its loop)
     - evaluated only at elaboration, to set the localparam ``PlaceMask``
   * - ``default`` arm of the unique case on ``decision`` in ``bzt_tagpipe``
     - every path of the block that sets ``decision`` gives one of its six
       named values
   * - the two early-return lines of ``port_of`` in ``bzt_dataarr_bank``
       (four branch points)
     - Verilator 5.052 never counts the taken arm of an ``if`` whose body is
       a ``return`` inside a function. In the coverage build of the dataarr
       unit test the function was entered 881,504 times and the else arm of
       the first ``if`` counted 664,459 times, so its return arm ran 217,045
       times and shows as not hit
   * - saturation of ``copy_age_q`` in ``bzt_mshr`` (two branch points)
     - the counter feeds only the assertion ``CopyServedInLimit``, and it
       reaches its limit only in a cycle where that assertion fails
   * - saturation of ``drain_held_q`` in ``bzt_wbuf`` (two branch points)
     - the simulation-only counter feeds only the assertion
       ``DrainHoldEnds``, and it reaches 3 only in a cycle where that
       assertion fails

Coverage results
~~~~~~~~~~~~~~~~

On commit 208fd0e the Adagrad engine's runs were chosen again, from 24
candidates measured on the RTL after the engine's review changes, with
``ada_rsp_stray`` among them (``ada_ref_self`` does not build under
Verilator, and the system test, whose points are mostly the cache's and the
pooling engine's, was left out of the selection). The candidates hold 286
line and 604 branch points and hit all 52 bins. The selection took
``ada_rows`` seed 1 and ``ada_reset`` seed 1 of the full-size harness build,
which measured 685 CPU seconds against 693 for the layout-size build of the
earlier choice, and reached 95.1 percent of lines, 98.5 percent of branches
and every bin. ``make coverage`` then passed on that commit, on six cores
otherwise idle, in 753 s of wall time: all 213 bins, 1,053 of 1,059 line
points (99.4 percent) and 2,098 of 2,120 branch points (99.0 percent), every
file of both engines at 90 percent or more (``bzt_ada_rate`` lowest at 90.2
percent of lines and 95.7 percent of branches), and 28 points not hit. The
engine's units reached 219 of 224 lines and 486 of 490 branches. The run
described next is the one of commit 6470678, with the earlier choice.

``make BUILD=build/ci PYTHON=<venv> COVERAGE_JOBS=2 COVERAGE_RUNS=2
coverage``, as CI runs it but with two runs at a time, made the 13 runs of
``dv/coverage_runs.txt`` on commit 6470678: the cache's five, the pooling
engine's six and the Adagrad engine's two. It ran under ``taskset -c 2-7
nice``, on six cores shared with other work (load 20 to 30), with two builds
of three compiler processes at a time and a compiler cache that started
empty. All 13 runs passed and the target passed. The runs hit all 213 cover
bins (86 of the cache, 75 of the pooling engine, 52 of the Adagrad engine),
1,052 of 1,057 line points (99.5 percent) and 2,096 of 2,118 branch points
(99.0 percent), with 11 points waived (4 of them hit). Every file of both
engines reached 90 percent of its lines and branches. The check took 1,090 s
of wall time, 2,807 CPU seconds in its five builds and 226 in its runs:

.. list-table:: Builds and runs of ``make coverage``, commit 6470678
   :header-rows: 1

   * - Build
     - Runs
     - Build CPU
     - Run CPU
   * - ``dv/tb/train.f``
     - ``top_stress``, ``top_decerr``, ``top_credit_errors``,
       ``top_reset_writes``
     - 752 s
     - 116, 1, 4 and 4 s
   * - ``dv/tb/train_directed.f``
     - ``top_data_errors``
     - 981 s
     - 63 s
   * - ``dv/pool/tb/infer.f``
     - ``pool_rows_infer``, ``pool_first_cycle_infer``,
       ``pool_tenant_cut_infer``
     - 266 s
     - 1, 4 and 2 s
   * - ``dv/pool/tb/train.f``
     - ``pool_stress``, ``pool_reset``, ``pool_perf_fwd_slow``
     - 304 s
     - 7, 1 and 14 s
   * - ``dv/ada/tb/layout.f``
     - ``ada_rows_layout``, ``ada_reset_layout``
     - 503 s
     - 3 and 6 s

.. list-table:: Line and branch points hit, by unit, commit 6470678
   :header-rows: 1

   * - Unit
     - Line
     - Branch
   * - top
     - 1 of 1
     - none
   * - ports
     - 12 of 12
     - 28 of 28
   * - csr
     - 50 of 50
     - 140 of 142
   * - ingress
     - 19 of 19
     - 53 of 54
   * - keyhash
     - 18 of 18
     - 8 of 8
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
   * - gradacc
     - 27 of 27
     - 72 of 72
   * - wbuf
     - 80 of 80
     - 161 of 164
   * - axim
     - 37 of 37
     - 91 of 92
   * - maint
     - 41 of 41
     - 49 of 50
   * - egress
     - 30 of 30
     - 64 of 64
   * - shared
     - 16 of 16
     - 36 of 36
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
   * - ada_intake
     - 37 of 37
     - 90 of 90
   * - ada_norm
     - 10 of 10
     - 22 of 22
   * - ada_state
     - 36 of 37
     - 93 of 94
   * - ada_rate
     - 38 of 41
     - 44 of 46
   * - ada_scale
     - 36 of 36
     - 50 of 50
   * - ada_issue
     - 22 of 22
     - 66 of 66
   * - ada_rsp
     - 14 of 14
     - 18 of 18
   * - total
     - 1,052 of 1,057 (99.5 percent)
     - 2,096 of 2,118 (99.0 percent)

The eight engine points not hit are the saturation arm of the counter add
in ``bzt_ada_csr``, the subnormal exponent arms of both divide operands, the
far-shift arm of the quotient and the infinite and overflowing norm arms in
``bzt_ada_rate``, and, in ``bzt_ada_state``, the arm of a command that is
not a read and the ``default`` of its command state. The 23 candidate runs
together miss only two of them, the counter saturation and the ``default``,
and the unit tests that hit the other six run in the simulator in CI. The
other 19 points not hit lie in the units of the cache and the pooling
engine, whose runs are unchanged.

Before the engine's runs were chosen again, ``make BUILD=build/step1
COVERAGE_JOBS=1 COVERAGE_THREADS=3 COVERAGE_RUNS=1 coverage`` made the 14
runs of the former list, with the engine's ``ada_issue``, ``ada_rate`` and
``ada_smoke_full``, on commit 35f775e with the engine's cover point file
already named in ``dv/run_tests.py``. Every run passed, every file had a
unit, and lines (1,052 of 1,057), branches (2,091 of 2,118), each engine
file (``bzt_ada_csr`` lowest, 23 of 25 lines and 97 of 102 branches) and the
bins of the cache and the pooling engine met the target. It failed only
because no run built the engine's harness, so the engine's covergroups had
no data.

``make coverage`` with the five runs of ``dv/coverage_runs.txt``, on the
working tree of commit b894438 before these changes were committed, passed
all five runs, hit all 86 cover bins, 667 of 668 line points (99.9 percent)
and 1,230 of 1,246 branch points (98.7 percent), with 8 points waived. It
ran on two cores that nothing else used, with one build of two compiler
processes and two runs at a time. The 17 points not hit are listed in
``build/coverage/gaps.txt``. Three of them are arms that only the inference
variant takes (``Training`` false in ``bzt_dataarr_egress``,
``bzt_mshr_replay`` and ``bzt_maint``), since no inference build is in the
runs, and two are the arms for a weight of 0 in ``bzt_axim`` and
``bzt_ingress``. The others lie in ``bzt_csr_events``, ``bzt_mshr``,
``bzt_mshr_fill``, ``bzt_sketch``, ``bzt_tagpipe`` and ``bzt_wbuf_poison``.
The 69 candidate runs together hit every line and branch point, so each of
these was reached under coverage by a test that CI now runs only in the
simulator, where no coverage is counted.

``make BUILD=build/pool_ci coverage`` with the eight runs of
``dv/coverage_runs.txt``, the five above and the pooling engine's three, on
the working tree of commit a9d7ea1 with the engine's files, passed all eight
runs, hit all 86 cover bins, 816 of 818 line points (99.8 percent) and 1,581
of 1,602 branch points (98.7 percent), with the same 8 points waived. It ran
with one build of three compiler processes and two runs at a time on cores
shared with other work, and took 455 s of wall time and 1,159 CPU seconds
(builds 1,014, runs 144). The engine's three builds took 7 to 12 CPU seconds
each there, because the compiler cache held their objects from the
candidate run. Without it they take 163 CPU seconds (see Choosing the
coverage runs), so the engine adds about 175 CPU seconds to the check. Every
file of the engine reached 90 percent of its lines and branches:

.. list-table:: Pooling engine files in ``make coverage``
   :header-rows: 1

   * - File
     - Line
     - Branch
   * - ``bzt_pool_cmd.sv``
     - 16 of 17
     - 23 of 24
   * - ``bzt_pool_cmd_grad.sv``
     - 11 of 11
     - 40 of 40
   * - ``bzt_pool_csr.sv``
     - 20 of 20
     - 61 of 62
   * - ``bzt_pool_issue.sv``
     - 21 of 21
     - 51 of 54
   * - ``bzt_pool_mac.sv``, ``bzt_fp_mul.sv``, ``bzt_fp_narrow.sv``,
       ``bzt_pool_out.sv``, ``bzt_pool_rob.sv``, ``bzt_pool_scale.sv``
     - every point
     - every point

Of the six engine points not hit, four are arms that only the inference top
takes (``Training`` false in ``bzt_pool_cmd`` and three in
``bzt_pool_issue``), since no run of the list builds the inference engine.
The fifth is the refusal of a backward bag in ``bzt_pool_cmd``, and the
sixth the saturation of a 32-bit counter in ``bzt_pool_csr``. The candidate
runs together hit every engine point but that saturation, so none is
waived. The ``pool_issue`` unit tests, which did not build in Verilator when
the candidates ran, are not among them.

``make BUILD=build/covfinal2 coverage TESTS='pool_*'`` made the engine's six
runs of the present list on commit 5c87dac, with one build of two compiler
processes and two runs at a time on cores shared with other work (load about
30). All six passed. The two builds took 555 CPU seconds (239 for the
inference harness, 316 for the training harness) and the runs 24, in 687 s
of wall time. The runs hit all 75 bins of the engine's covergroups, every
line point of the engine's build (168) and 409 of its 412 branch points. The
three not hit are the two saturation arms of the 32-bit counters in
``bzt_pool_csr`` and the narrow rounding arm of ``bzt_fp_add``, which only
the cache's accumulator takes. The target failed as it does for a partial
run, on the cache's units and covergroups, of which it held no data. The
same six runs on commit 88064e1, before a change of the engine's beat
banks, hit all 75 bins, 170 of 170 line points and 413 of 416 branch points.
No ``make coverage`` with both blocks' runs was made on this change.

The run of ``make coverage`` inside ``.ci/run`` on commit 0b0f59c, with the
port boundary, the split units and the waivers of section Waivers, passed
all 90 runs, hit every cover bin of the test plan, 668 of 668 line points
and 1,245 of 1,246 branch points, with 8 points waived (4 of them hit). The
one point not hit is the last arm of the choice of ``w_rd_valid`` in
``bzt_wbuf``, taken while both writes at the head of the memory port's order
have been read. Every unit reached 100 percent of its lines
and branches except wbuf (163 of 164 branch points), and the new unit of the
port boundary hit 11 of 11 lines and 26 of 26 branch points.

The waivers were checked on the data of the mshr, wbuf and dataarr unit
tests, where they left out exactly these lines (eight branch points, four of
them hit).

The table gives each unit's figures in the ``make coverage`` of the two-core
CI run on commit a9d7ea1 (section Continuous integration), from the five runs
of ``dv/coverage_runs.txt``, after the waivers. Every cover bin of the test
plan was hit. The 17 points not hit are listed in ``build/coverage/gaps.txt``
of that run.

.. list-table:: Line and branch points hit, by unit, commit a9d7ea1
   :header-rows: 1

   * - Unit
     - Line
     - Branch
   * - top
     - 1 of 1
     - none
   * - ports
     - 11 of 11
     - 26 of 26
   * - csr
     - 49 of 49
     - 138 of 140
   * - ingress
     - 23 of 23
     - 67 of 68
   * - keyhash
     - 18 of 18
     - 8 of 8
   * - tagpipe
     - 61 of 62
     - 100 of 100
   * - sketch
     - 51 of 51
     - 86 of 88
   * - mshr
     - 124 of 124
     - 231 of 236
   * - dataarr
     - 108 of 108
     - 131 of 132
   * - gradacc
     - 27 of 27
     - 72 of 72
   * - wbuf
     - 80 of 80
     - 161 of 164
   * - axim
     - 36 of 36
     - 89 of 90
   * - maint
     - 40 of 40
     - 47 of 48
   * - egress
     - 29 of 29
     - 62 of 62
   * - shared
     - 9 of 9
     - 12 of 12
   * - total
     - 667 of 668 (99.9 percent)
     - 1,230 of 1,246 (98.7 percent)

These figures and the engine's below were measured while ingress, rob and
cmd's gradient buffer still held their own bank queues, which now count in
the ``shared`` unit as ``bzt_queued_bank``. The coverage run on commit
6470678 measured every unit again with the shared bank, and its figures are
in the table Line and branch points hit, by unit, commit 6470678.

Known limits of these figures:

- Verilator 5.052 never counts the taken arm of an ``if`` whose body is a
  ``return`` inside a function. The two such arms of ``port_of`` in
  ``bzt_dataarr_bank`` are waived for this reason, and any new one would
  show as not hit.
- A module that no build instantiates has no points, so it does not lower
  the figures. Only a unit without any points fails the target.
- Every test that passes under ``make test`` also passes in its coverage
  build. The tagpipe unit test failed there only while its build used split
  functions (see Builds), and ``tb_wbuf_full`` seed 2 only on a testbench
  whose clear case could poison the whole table by chance, which has been
  fixed.

The directed and stress tests also reach the cases below, which are checked by
the tests themselves and printed in their logs rather than sampled by a
covergroup.

.. list-table:: Cases reached by directed and stress tests
   :header-rows: 1

   * - Case
     - Test
   * - flush and invalidate of everything, and of one table
     - ``tb_maint``, ``tb_fill_error``, ``tb_model_cases``
   * - reset in mid-traffic, request in the first cycle after reset
     - ``tb_reset``
   * - reset in mid-traffic with maintenance running, every tenant active
     - ``tb_stress``
   * - flush and invalidate of a table, a tenant and everything, and poison
       clear of a table and of everything, under traffic
     - ``tb_stress``
   * - way masks and weights rewritten under traffic, one- and two-way masks
     - ``tb_stress``, ``tb_maint``
   * - write errors on B, with the key answered POISON and read back after a
       clear
     - ``tb_stress``, ``tb_fill_error``
   * - a tenant without response credits for long stretches while the others
       run
     - ``tb_stress``, ``tb_maint``
   * - payloads held back, and payloads ahead of their request
     - ``tb_stress``
   * - rows wrapping past the top of the address space
     - ``tb_stress``
   * - corrected word under a lookup, an update and a flush
     - ``tb_data_errors``
   * - uncorrectable word in each beat under a lookup hit, an update hit, an
       update chain, a dirty victim, a flush and a copy from a write-back
       entry
     - ``tb_data_errors``
   * - poison store share full and a poisoned table
     - ``tb_data_errors``
   * - sweep write dropped after an increment of its word
     - ``tb_sketch_sweep``
   * - W beats ahead of their AW, refused maintenance command
     - ``tb_review_impl``

Deliberate faults
-----------------

``make mutants`` applies each one-line fault of ``dv/mutants.tsv`` to a copy
of the tree under ``$(BUILD)/mutants`` and runs the test that its row names
on every seed of that test in ``dv/tests.txt``. These faults are deliberate
test bugs and never reach the product. A fault is caught when a seed fails,
its cycle watchdog included. A fault that does not build, or a run stopped at
the wall-clock limit, is not a catch and fails the target, as does a
survivor that ``dv/mutants_waived.txt`` does not settle. The units run in CI
are those of ``dv/mutant_units.txt``.

The rows are drawn by ``scripts/mutants.py draw UNIT TEST``, which takes
the lines that the unit's share lacks with ``shuf`` from a fixed random
stream, half of the share from control logic and half from data, and
applies the first operator of a fixed list that fits the line. Assertions,
simulation-only code and lines already in the table are never drawn. Rows
are only added, and a new row takes the number after the highest. A row
leaves the table only when it no longer builds or its line is gone. A row
whose line moved keeps its place, because the run takes the nearest line of
the same text, and one whose line moved unchanged into another file follows
it there. A draw after a row has left adds only its replacement, and
``--file PATH`` draws it from the module that took over the unit's lines.

M11 (ingress) and M31 (pool_cmd) faulted the queue count of their unit's own
bank queues. That logic is now ``bzt_queued_bank``, where the line reads
differently, so both rows left. Their replacements were drawn from that
module::

    scripts/mutants.py draw ingress ingress --file rtl/bzt_queued_bank.sv
    scripts/mutants.py draw pool_cmd pool_cmd --file rtl/bzt_queued_bank.sv

M41 (ingress, data) takes the queue's second entry from outside the queue
when the head is written. Only the payload buffer at eight tenants ever
fills that entry (Microarchitecture, section Ingress), so the ingress unit
test, whose block has four tenants, also runs the payload buffer at eight
tenants. Five tenants send beat 0 while one tenant's two rows move back to
back, which fills both places of bank 0's queue, and the check requires it.
M41 is caught there by the assertion ``WriteInOrder`` of the bank. The cache
keeps 30 rows (M01 to M10, M12 to M30 and M41).

The pooling engine's share is 10 rows (M32 to M40 and M42), drawn for its
units with their unit tests: two each for cmd (``pool_cmd``), issue
(``pool_issue``), rob (``pool_rob``) and mac (``pool_mac``), and one each for
csr (``pool_csr``) and out (``pool_out``). Six rows are in control logic and
four in data. ``make BUILD=build/pool_ci mutants MUTANT_UNITS='pool_cmd
pool_issue pool_rob pool_mac pool_csr pool_out' MUTANT_JOBS=1`` caught all 10
on their first seed, in 20 s of wall time and 21 CPU seconds, and the whole
table (``make BUILD=build/pool_ci mutants MUTANT_JOBS=3``) caught 39 of 40,
with M16 proved equivalent as before, in 25 s and 75 CPU seconds. These two
runs were made with M31, before it was replaced by M42. With M41 and M42 in
the table, ``make BUILD=build/mut_all mutants MUTANT_JOBS=2`` caught 39 of 40
on their first seed, with M16 proved equivalent, in 385 s of wall time on a
machine shared with other work. Each engine fault was run again by hand on
seed 1 to read the check that failed.

.. list-table:: Pooling engine rows of ``dv/mutants.tsv``
   :header-rows: 1

   * - Row
     - File
     - Class
     - Fault
     - Caught by, first failing check on seed 1
   * - M32
     - ``bzt_pool_cmd_grad.sv``
     - data
     - the gradient buffer's ready term for one beat computed with ``-``
     - ``pool_cmd``, gradient beats taken ahead of their bags
   * - M33
     - ``bzt_pool_issue.sv``
     - control
     - the read-pending term inverted against the last beat
     - ``pool_issue``, gradient read valid
   * - M34
     - ``bzt_pool_issue.sv``
     - data
     - a payload credit returned as a decrement
     - ``pool_issue``, payload credit count
   * - M35
     - ``bzt_pool_rob.sv``
     - control
     - the status check of a slot inverted on its kind
     - ``pool_rob``, row error missing for a slot
   * - M36
     - ``bzt_pool_rob.sv``
     - data
     - the next head moving backwards
     - ``pool_rob``, ring did not drain
   * - M37
     - ``bzt_pool_mac.sv``
     - control
     - the in-bag flag never cleared
     - ``pool_mac``, assertion ``BagFramed``
   * - M38
     - ``bzt_pool_mac.sv``
     - data
     - the following-beat compare against the previous beat less one
     - ``pool_mac``, assertion ``BeatsInRow``
   * - M39
     - ``bzt_pool_csr.sv``
     - control
     - the error count register selected on every other address
     - ``pool_csr``, assertion ``OneRegSelected``
   * - M40
     - ``bzt_pool_out.sv``
     - control
     - the backward-bag flag set on forward bags
     - ``pool_out``, bag counters
   * - M42
     - ``bzt_queued_bank.sv``
     - control
     - the queue head written while the queue is empty
     - ``pool_cmd``, assertion ``WriteHasSource`` of the queued bank

The Adagrad engine's share is 12 rows (M43 to M54), two for each unit,
drawn with the unit's own test: rate (``ada_rate``), state (``ada_state``),
intake (``ada_intake``, drawn from ``bzt_ada_intake.sv`` and
``bzt_ada_intake_buffer.sv``), lanes (``ada_lanes``, from ``bzt_ada_norm.sv``
and ``bzt_ada_scale.sv``), issue (``ada_issue``, from ``bzt_ada_issue.sv``
and ``bzt_ada_rsp.sv``) and csr (``ada_csr``). In each pair one row comes
from the control operators and one from the data operators. The script
lists the files of lanes and issue, whose modules do not carry the unit's
name, and draws a unit's data row from all of its files, not only from the
file of its control row. Both lanes rows
fell in norm and both issue rows in issue, so scale and rsp carry none.
``make mutants MUTANT_UNITS='ada_rate ada_state ada_intake ada_lanes
ada_issue ada_csr' MUTANT_JOBS=2`` caught all 12 on their first seed, in
15 s of wall time and 19 CPU seconds, with no survivor, so no test was
added and no row was proved equivalent. The six tests had passed all their
seeds on the unchanged tree just before. Each fault was run again by hand
on seed 1 to read the check that failed.

.. list-table:: Adagrad engine rows of ``dv/mutants.tsv``
   :header-rows: 1

   * - Row
     - File
     - Class
     - Fault
     - Caught by, first failing check on seed 1
   * - M43
     - ``bzt_ada_rate.sv``
     - control
     - the dividend's leading-zero count extended with a one in the quotient exponent
     - ``ada_rate``, special case k = lr / eps, k 2f800000 for 3f800000
   * - M44
     - ``bzt_ada_rate.sv``
     - data
     - the square root of zero built two bits too wide, so its sign is dropped
     - ``ada_rate``, special case with m of -0, k 7f800000 for ff800000
   * - M45
     - ``bzt_ada_state.sv``
     - control
     - the row address of a state command never stepped
     - ``ada_state``, state word m unknown where a value was expected
   * - M46
     - ``bzt_ada_state.sv``
     - data
     - the state RAM's port request defaulting high
     - ``ada_state``, assertions ``PortKnown`` of the unit and ``AddrInRange`` of the RAM
   * - M47
     - ``bzt_ada_intake_buffer.sv``
     - control
     - every beat of the own tenant refused, not only a first beat without room
     - ``ada_intake``, payload error valid where none was expected
   * - M48
     - ``bzt_ada_intake.sv``
     - data
     - the flight entry's valid set where it is cleared
     - ``ada_intake``, valid output high in reset
   * - M49
     - ``bzt_ada_norm.sv``
     - control
     - the lane valid taken on a valid beat or a BF16 format, where both are required
     - ``ada_lanes``, assertion ``UpperSquaresBf16``
   * - M50
     - ``bzt_ada_norm.sv``
     - data
     - a pipeline stage taking the valid of the stage four places earlier
     - ``ada_lanes``, G of an FP32 row
   * - M51
     - ``bzt_ada_issue.sv``
     - control
     - the started flag set where it is cleared
     - ``ada_issue``, payload started before its update was accepted
   * - M52
     - ``bzt_ada_issue.sv``
     - data
     - the forward register's valid set where it is cleared
     - ``ada_issue``, request forwarded with no flight entry
   * - M53
     - ``bzt_ada_csr.sv``
     - control
     - the error log's overflow bit never set
     - ``ada_csr``, ERR_STATUS of refused tenant writes
   * - M54
     - ``bzt_ada_csr.sv``
     - data
     - the APB slave error set where it is cleared
     - ``ada_csr``, pslverr in reset

Continuous integration
----------------------

CI runs ``.ci/run`` on the machine that submits the change, which has 2 or 8
cores, and a run must end within two hours. The script installs the Debian
packages that it misses (make, g++, ccache, the Python virtual environment
and the like), creates a virtual environment in a temporary folder and
installs NumPy and ml-dtypes into it, because the system Python may refuse
installs. It runs with an empty or unwritable home folder. Every Python step
of the Makefile runs under ``$(PYTHON)``, which the script sets to the
environment's interpreter. The checks then run one after the other, and each
prints its wall and CPU time::

    make lint test elab cases mutants formal coverage

``make test``, ``make mutants``, ``make formal`` and ``make coverage`` take
their parallel jobs from the number of cores (``nproc``), so a machine with 2
cores runs 2 at a time. ``make test`` leaves to ``make coverage`` the runs
of ``dv/coverage_runs.txt`` (see Coverage), so that no seed runs twice, and
every other seed of ``dv/tests.txt`` runs in the simulator at its full
length.

The run of ``.ci/run`` on commit b894438, on an idle 8-core machine, passed
in 54 minutes with 322 CPU minutes, which a 2-core machine would need over
160 minutes for. Most of it was coverage (11,880 CPU seconds, 30 builds and
90 runs) and ``make test`` (5,071 CPU seconds). Three changes bring the CPU
time down:

- Each simulator run uses one thread (see Running the tests).
- ``make coverage`` makes only the five runs chosen from the measured
  contributions (see Choosing the coverage runs), in two builds instead of
  30, and the other 85 runs of its former set run in the simulator.
- Each per-run wall-clock limit is far above the longest run (1,800 s
  against 97 s in ``make test``, 7,200 s against 85 s in ``make
  coverage``), so a loaded machine does not fail a run that is still
  working.

No seed was moved out of CI, because CI fits its time with every seed, and
there is no ``make regress`` target.

``.ci/run`` was run as CI runs it, from a clean clone of commit a9d7ea1 with
an empty home folder, on two cores that nothing else used (``taskset -c
0,1``, so ``nproc`` gave 2), while a layout run used other cores of the
machine. It passed in 2,809 s (47 minutes), installs included. Every run
passed: 231 in ``make test``, 29 of the 30 deliberate faults caught (the
other, M16, is proved equivalent), 11 formal jobs, and the five runs
of ``make coverage``.

.. list-table:: ``.ci/run`` on 2 cores, commit a9d7ea1 (CPU time is user plus system)
   :header-rows: 1

   * - Check
     - Wall
     - CPU
   * - ``lint``
     - 22 s
     - 22 s
   * - ``test``
     - 1,636 s (231 runs)
     - 3,255 s
   * - ``elab``
     - 2 s
     - 1 s
   * - ``cases``
     - under 1 s
     - under 1 s
   * - ``mutants``
     - 23 s
     - 44 s
   * - ``formal``
     - 435 s (11 jobs)
     - 863 s
   * - ``coverage``
     - 675 s (2 builds, 5 runs)
     - 1,246 s
   * - total, with installs
     - 2,809 s (47 minutes)
     - about 5,430 s

Against the run of b894438 (54 minutes on 8 cores, about 322 CPU minutes),
the CPU time fell to about 90 minutes. Two builds took 1,093 of the 1,246
CPU seconds of ``make coverage``. The longest formal job, ``mshr:check``,
held one core for 274 of the 435 s of ``make formal`` while the other core
ran the remaining ten jobs.

The run on 8 cores is given in the table below. It was made later, on
commit 67990bd, which adds the pooling engine's tests, coverage runs and
deliberate faults to the checks of a9d7ea1 and changes no RTL of the cache,
so it is an upper bound for the release. That machine was otherwise idle.
Every run passed: 324 in ``make test``, 39 of the 40 deliberate faults
caught (the other, M16, is proved equivalent), 11 formal jobs and the
eight runs of ``make coverage``. Its runs took more CPU time than the same
runs on two cores (``make test`` 4,531 CPU seconds, of which the engine's
tests take about 190), probably because eight runs at a time share the
memory and caches of the machine.

.. list-table:: ``.ci/run`` on 8 cores, commit 67990bd
   :header-rows: 1

   * - Check
     - Wall
     - CPU
   * - ``lint``
     - 35 s
     - 36 s
   * - ``test``
     - 571 s (324 runs)
     - 4,531 s
   * - ``elab``
     - 3 s
     - 2 s
   * - ``cases``
     - 7 s
     - 9 s
   * - ``mutants``
     - 15 s (40 faults)
     - 99 s
   * - ``formal``
     - 338 s (11 jobs)
     - 1,094 s
   * - ``coverage``
     - 221 s (5 builds, 8 runs)
     - 1,241 s
   * - total, with installs
     - 1,203 s (20 minutes)
     - 7,027 s

The pooling engine's share of these checks was measured on its own, on three
of the machine's cores shared with other work, with ``BUILD=build/pool_ci``:

.. list-table:: CPU time added by the pooling engine (user plus system)
   :header-rows: 1

   * - Check
     - What ran
     - CPU time
   * - ``lint``
     - Verilator and slang on both engine tops
     - 8 s
   * - ``test``
     - ``TESTS='pool_*' TEST_ARGS=--leave-coverage-runs``, 83 runs
     - 112 s
   * - ``elab``
     - both engine tops
     - under 1 s
   * - ``cases``
     - ``dv/pool/gen/gen_pool_cases.py``
     - 2 s
   * - ``mutants``
     - the engine's 10 rows, one job
     - 21 s
   * - ``coverage``
     - the engine's 3 runs and 3 builds, from the candidate run
     - about 175 s
   * - total
     -
     - about 320 s

On two cores this added about three minutes to the wall time of ``.ci/run``.
The engine's cover points replaced its three coverage runs by six runs in
the two harness builds, which took 579 CPU seconds in ``make coverage`` at a
load of about 30 (1,280 in the candidate runs, at a load of 16 to 28), and
the tests of the first cycle, the tenant cut and
the gradient rows add 16 runs, two of which ``make coverage`` makes. The 16
took 57 CPU seconds in ``make test`` at a load of about 20. ``.ci/run`` was
not timed again.

The Adagrad engine's top-level tests add 18 runs to ``make test`` and the
Zipf generator to ``make cases``. They were measured on their own, on
cores shared with other work:

.. list-table:: CPU time added by the Adagrad engine's top-level tests (user plus system)
   :header-rows: 1

   * - Entry
     - Seeds
     - CPU time
   * - ``ada_rows``, ``ada_rows_layout``
     - 1, 2 and 1
     - 3.1, 2.9 and 2.5 s
   * - ``ada_stress``, ``ada_stress_layout``
     - 1, 2, 3 and 1, 2
     - 11.4, 15.1, 12.9 and 14.4, 15.3 s
   * - ``ada_fence``, ``ada_fence_layout``
     - 1, 2 and 1
     - 4.8, 4.1 and 4.0 s
   * - ``ada_reset``, ``ada_reset_layout``
     - 1, 2 and 1
     - 7.9, 8.2 and 7.8 s
   * - ``ada_perf_update``, ``ada_perf_hot``
     - 1
     - 9.6 and 8.6 s
   * - ``ada_latency_lookup``, ``ada_latency_update``
     - 1
     - 2.7 and 3.1 s
   * - ``dv/ada/gen/gen_ada_zipf.py`` in ``make cases``
     -
     - under 1 s
   * - total
     -
     - about 139 s

Seed 1 of ``ada_rows`` and of ``ada_reset`` is in ``dv/coverage_runs.txt``,
so CI makes those two runs under Verilator in ``make coverage`` and every
other seed of these entries in the simulator. Before the runs were chosen
again, these were the layout-size entries. The engine's share of ``make
coverage`` was then the layout harness build and its two runs, 503 and 9
CPU seconds in the run of commit 6470678, in
place of the three unit and smoke builds of its former runs (187 CPU seconds of
builds and 11 of runs in a run of those three alone). ``.ci/run`` was not
timed with them.

Release 1.1 run
~~~~~~~~~~~~~~~

``.ci/run`` was run as CI runs it, from a clean clone of commit 01a3de9
with an empty home folder, on two cores that nothing else used
(``taskset -c 0,1``, so ``nproc`` gave 2). During its first 25 minutes four
layout runs and their equivalence runs used the other six cores of the
machine, and from then on the machine was otherwise idle. It passed in
5,544 s (92 minutes), installs included, over the 75 minutes set for it and
within CI's limit of two hours. Every check passed: 381 runs of ``make
test`` (and the three known failures of ``dv/known_failures.txt``), 51
deliberate faults (50 caught and M16 proved equivalent), 19 formal jobs and
the 13 runs of ``make coverage``. The commits after 01a3de9 change only
documents, except that the Adagrad engine's two coverage runs were chosen
again on commit 208fd0e (section Coverage results), where ``make coverage``
passed on its own.

.. list-table:: ``.ci/run`` on 2 cores, commit 01a3de9 (CPU time is user plus system)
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
``mshr:check`` (596 s) holds one core for most of ``make formal`` while the
other core runs the remaining 18 jobs. The longest runs of ``make test``,
which start first, shared the memory and caches of the machine with the
layouts, so the first part of the run is not a measure of an idle machine.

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
   * - 4, write errors and uncorrectable words poison the key
     - ``tb_data_errors``, ``tb_fill_error``, ``tb_model_cases``
   * - 6, write-back entries and update-miss bandwidth
       (``perf_update_miss_bandwidth``)
     - ``tb_perf_update_miss``, ``tb_perf_mixed_miss``
   * - 7, payload rows and update-miss shares (``perf_update_miss_shares``)
     - ``tb_perf_update_miss``, ``tb_perf_update_shares``
   * - 9, fill buffer accesses with merged update misses
       (``perf_update_miss_merged``)
     - ``tb_review_fillbuf`` with the RREADY check
   * - 10, flush, update, flush (``top_flush_update_flush``)
     - ``tb_model_cases``
   * - 11, held fill behind a failed write, and a copy from an entry with an
       uncorrectable word
     - ``tb_model_cases``, ``tb_data_errors``
   * - 12, poison store share
     - ``tb_data_errors``
   * - 13, forwarded result of an update on an uncorrectable word
     - ``tb_data_errors``
   * - 14, status on the last beat
     - ``tb_data_errors``
   * - 15, one waiting command per tenant
     - ``tb_maint``, ``tb_review_impl``
   * - 16, clear with a clean copy resident
     - ``tb_model_cases``, ``tb_data_errors``
   * - 17, write-back entry matched while it drains
     - ``tb_corner_wb_update`` passes through the window, without targeting
       the cycle
   * - 18, miss behind a suppressed write
     - ``tb_data_errors`` passes through the window, without targeting the
       cycle
   * - 19, update after an update in consecutive slots
     - ``tb_review_rmw``, ``tb_review_fillbuf``, ``tb_data_errors``
   * - C1, walk step and retirement in one slot and set
     - ``tb_corner_flush_updates``, ``tb_model_cases``, reached by chance
       only
   * - C2, hits on flushed rows
     - ``tb_review_impl``, ``tb_model_cases``
   * - C3, read behind a newer write whose older write fails
     - ``tb_review_impl``
   * - C4, no AW for a suppressed write, and W before AW
     - ``tb_data_errors``, ``tb_review_impl``
   * - C5, table clear drops clean copies
     - ``tb_data_errors``, ``tb_model_cases``
   * - C6, refusal of an overlapping command
     - ``tb_review_impl``
   * - Protocol models, ``top_lookup_at_retirement``
     - ``tb_model_cases``
   * - C10, a write failing between a poison clear's walk and its lift
       (``top_poison_window``)
     - ``tb_poison_window``

Results
-------

Every top-level test and self-test in ``dv/tests.txt`` passed on its listed
seeds, started from a random register state, except the runs listed in
``dv/known_failures.txt``.
The measured figures below come from ``make test`` (tests ``perf_hit``,
``perf_miss``, ``perf_shares``, ``perf_update_shares``, ``perf_isolation``,
``perf_writeback``, ``perf_update_miss``, ``perf_mixed_miss`` and
``perf_merge_miss``, full size, seed 1).

.. list-table:: Measured figures
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - hit latency, cycles
     - at most 12
     - 11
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
     - 0.925 (0.927 on seed 2, run by hand before the replay change),
       write bandwidth 0.927
   * - AXI read bandwidth, misses half lookups and half updates with dirty
       victims, 150-cycle memory
     - at least 0.90
     - 0.993 (0.994 on seed 2), write bandwidth 0.987 (0.980 on seed 2)
   * - eight waiters per miss, half updates: cycles between responses of one
       row, last R beat to last response, responses per cycle
     - none set. The replay issues one beat a cycle (Microarchitecture, Mshr)
     - 8.40 cycles, 85.2 cycles, 0.246 (6.86, 67.4 and 0.246 before the
       port registers)
   * - read shares at weights 4:2:1:1, update misses with dirty victims
     - within 5 percent of 0.5, 0.25, 0.125, 0.125
     - 0.500, 0.250, 0.125, 0.125
   * - Zipf tenant hit rate change when a scan on disjoint ways starts
     - at most 0.01
     - +0.0013 (0.5662 alone, 0.5675 with the scan)
   * - W use, 16 queued write-backs (``perf_writeback``)
     - none stated
     - 1.00 (0.81 before axim named the write after the head)
   * - W use, flush of 4,096 dirty rows (``perf_writeback``)
     - none stated
     - 0.80

The mixed-miss read bandwidth fell by 0.002 to 0.003 on seeds 1 to 3 when the
replay queue stopped holding a lookup's beats, with one deficit for reads and
writes. With separate read and write deficits at the memory port it is back at
0.994 on seeds 1 and 2.

Two windows of the Zipf tenant alone gave 0.5679 and 0.5670, so the
measurement repeats to about 0.001. A copy of ``tb_perf_isolation`` with both
way masks set to all ways, run by hand, measured a change of -0.0345, so the
test sees a scan that can take the Zipf tenant's ways.

In the flush of 4,096 rows the 4,096 writes take 20,463 cycles, one row
every five cycles, which is the rate at which the walk copies dirty rows into
the write-back buffer. That figure is bound by the walk, not by W. A copy of
the write-back buffer that let W reads go ahead of copy-in beats, run by
hand, gave 0.80 again, with W waiting for rows.

The register decode of csr was rewritten to decode each address once, with
no change in behaviour intended. Besides ``tb_csr`` and ``tb_csr_layout``, the
equivalence checker proved the synthesized netlist of the new csr equal to
the RTL before the rewrite, at full and at layout size, in runs made by
hand.

Every measured target is met, and no test of the cache is listed in
``dv/known_failures.txt``. The file lists two tests of the pooling engine,
``pool_first_cycle_own_credit`` and ``pool_first_cycle_own_credit_infer``.
Each pulses the engine's own tenant bit of ``req_credit_i`` (and of
``pay_credit_i`` on the training top) in the first cycle after reset, which
returns credits that were never spent. The pooling engine interface
specification (sections Reset and Errors) makes that a row-server error,
which the engine's credit assertions flag as specified, so both fail by
design of their stimulus (section Pooling engine tests).

The update-miss bandwidth was 0.75 before each miss's allocating request was
served from its R beats on the way into the fill buffer and W carried a beat
every cycle across back-to-back writes (Microarchitecture, sections Miss
stream budget and Memory port). The new tests were also run by hand against
that earlier design, which gave 0.865 in ``tb_perf_mixed_miss`` (under its
0.90 target) and 24.1 cycles per waiter, 202 cycles from the last R beat to
the last response and 0.233 responses per cycle in ``tb_perf_merge_miss``.

The tenant isolation figures below come from ``make test`` (tests
``iso_quota``, ``iso_stall``, ``iso_wbfull``, ``iso_admission``,
``iso_counters`` and ``iso_reprogram``, seed 1). Where the layout size
differs, its figure follows in parentheses. Latencies are in cycles from the
request to the first response beat, less the memory time of a miss.

.. list-table:: Tenant isolation figures
   :header-rows: 1

   * - Figure
     - Limit
     - Measured
   * - flooding tenant's reads outstanding, cap 24 (6)
     - at most the cap, and reached
     - 24 (6)
   * - flooding tenant's reads outstanding, cap of the pool
     - exactly the MSHRs not owed to other minimums, 32 (10)
     - 32 (10)
   * - flooding tenant's response rows without credits, cap 16 (4)
     - at most the cap, and reached
     - 16 (4)
   * - flooding tenant's reads with AW held off
     - MSHR cap plus write-back cap plus 4, 32 (14)
     - 31 (13)
   * - quiet tenant's largest miss latency alone, then against the flood at
       its cap, at the pool and without credits
     - alone plus 119, 151 and 119 (47, 63 and 47)
     - 20, then 27, 23 and 27 (20, then 27, 27 and 27)
   * - first tenant's 2,000-hit stream alone, with a tenant without
       credits, with a tenant holding its payload
     - alone plus 87 (39), then alone plus 15
     - 8,012, 8,012 and 8,012 cycles
   * - first tenant's largest hit latency in that stream, and largest miss
       latency, in the same three cases
     - alone plus 87 (39), then alone plus 15
     - hits 71, 71 and 71, misses 20, 20 and 20
   * - both running tenants' 2,000-hit stream in the same three cases
     - none, another tenant hits in the data array
     - 8,012, 8,012 and 8,012 cycles
   * - miss latency whose dirty victim meets a full write-back buffer
     - alone plus 119 (87)
     - 20, as alone
   * - hot rows' hit rate alone and with a one-touch scan in their ways
     - every hot lookup hits
     - 1.0000 and 1.0000
   * - ``STALLS`` over a payload 504 cycles after its update
     - 503 to 508
     - 504
   * - read shares after writing weights 4:2:1:1, then 1:1:4:2
     - within 5 percent of each share
     - 0.500, 0.250, 0.125, 0.125, then 0.125, 0.125, 0.500, 0.250
       (0.4998, 0.2500, 0.1251, 0.1251, then 0.1251, 0.1251, 0.4999, 0.2499)
   * - second tenant's rows resident in the removed ways, before and after
       the first tenant's misses
     - none lost
     - 64 and 64

The admission decisions of ``tb_iso_admission`` matched the predictor and
the hand-worked sequences on every step, once the sketch fault in the table
below was fixed. A copy of ``tb_iso_reprogram`` with
the first tenant's mask left at all ways, run by hand, lost 32 of the second
tenant's 64 rows, so the test sees an allocation outside a mask. A copy of
``tb_iso_quota`` with the flood's way mask at all ways, so that its rows are
placed in the data array, run by hand at full size on seed 1, measured the
quiet tenant's largest miss at 27, 27 and 27 cycles. That is within the
limits, although the specification states no bound for that traffic. Every
``tb_iso_*`` test also passed, run by hand at full size on seed 3, from a
random two-state start of ``bzt_train_top``.

Five tests failed on the design when they were first run, and each found a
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
   * - ``tb_poison_window`` (full size, seeds 1 and 2)
     - A write of the table sent after the walk of a poison clear, whose B
       carried SLVERR before the clear took effect, was lifted with the
       clear, and lookups of its row returned HBM's older copy as OKAY. The
       poison store now marks what a clear lifts when the clear is written.
   * - ``tb_iso_admission`` (full size, seeds 1 and 2, and layout size)
     - The miss that completes the second aging window, with estimate 3
       against a victim of 3, was admitted. The sketch compared the miss's
       own estimate from before the halving with the victim's halved
       estimate (3 against 1) instead of both halved (1 against 1).
   * - ``tb_perf_update_shares`` (full size, seed 1), with the rule checkers
     - MSHRs whose changed rows were rejected by admission waited over 50,000
       cycles for their copy into a write-back entry while the four-tenant
       update stream ran, so the checkers' hold limit fired. The copy picker
       of the MSHR unit never moved its start, so low entries always won. It
       now rotates, and an assertion bounds the wait of a ready copy.

``tb_stress`` was run by hand on full-size seeds 1 to 44, layout seeds 1 to 12
and inference seeds 1 to 6 before its seeds were chosen. Every response and
image check, and every counter check but ``ERR_COUNT``, passed on all of
them. It found two faults:

.. list-table:: Faults found by the stress test
   :header-rows: 1

   * - Case
     - Expected
     - Seen
     - State
   * - Fill errors and write errors in one epoch, no tenant over its share of
       the poison store (``top_stress_error_count``, full size, seed 14, and
       ``top_stress_layout_error_count``, layout size, seed 2)
     - ``ERR_COUNT`` equals the failed fills plus the failed writes (Interface
       specification, Error log)
     - one to three events more (81 against 53 and 26 at seed 14), on 4 of
       44 full-size seeds and 4 of 12 layout seeds
     - fixed. A fill cancelled by its key's failed write logged a FILL event
       besides the WRITE event. Both entries stay as regression tests
   * - Full size, seed 12, second epoch after a reset in mid-traffic, every
       feature running (plusargs ``+no_poison_full``, ``+no_error_count`` and
       ``+wb_minimum_zero`` on the present test)
     - no assertion fires, and every maintenance command completes
     - the fill buffer assertion ``PoolNeverFull`` of the MSHR fires at cycle
       229,527, and two invalidates written afterwards never complete
     - fixed. An update beat offered to gradacc while the fill buffer pool had
       room stayed offered while R beats filled the pool, and the offer now
       checks the pool room in every cycle. The run draws
       write-back minimums of 0 for tenants that send updates, which the
       Interface specification no longer allows and which explains the hang,
       and with the other design fixes it passes, so it is not listed in
       ``dv/tests.txt``

At commit a9f5e59, full-size seed 2 of ``tb_stress`` answered a lookup of a
row (tag 87 of tenant 0, table 16, row 3649) ahead of an earlier request to
the same row (tag 81), at about cycle 130,000, with every value correct. Tag
81 was the allocating lookup of an MSHR that retired by drop while its lookup
still waited to replay. The closed MSHR no longer matched its key, so tag 87
allocated a new MSHR and was served from its own R beats first. A new MSHR is
now held before its AR while a closed MSHR of its key is still valid, and the
assertion ``NoBeatBehindClosedKey`` of the MSHR unit fires on that seed at
a9f5e59 without the fix. Later timing changes had already hidden the fault on
that seed, which runs as its own entry, ``top_stress_order``.

Formal checks
-------------

SymbiYosys checks the MSHR, write-back-buffer and tag rules on tagpipe, mshr
and wbuf, each unit alone, at two tenants, four sets, four ways, four MSHRs,
four response rows, four write trackers and four write-back entries. The rules
are written once, as checker modules in ``dv/checkers/`` that are bound to
every instance of their unit. The same checkers therefore run in the simulator
in the unit tests (``tb_tagpipe``, ``tb_mshr``, ``tb_wbuf`` and their
variants) and in every top-level test, where the other units drive the unit's
inputs. Each rule is one clocked expression (``assert property`` with
``disable iff`` on the reset and no implication or sequence), because Yosys,
which reads the design for SymbiYosys through ``read_slang``, takes nothing
more. The units' own assertions are left out of the proofs for the same
reason, except the three error assertions of the MSHR below
(``CopyWaitsForNoWrite`` in ``bzt_mshr_fill``, ``TakenErrorCurrent`` and
``NoErrorAfterTaken`` in ``bzt_mshr``). The MSHR harness restates them as
immediate assertions, and ``NoErrorAfterTaken``, which compares two cycles,
takes its antecedent from a register.

The pooling engine's reorder ring and gradient row buffer are proved in the
same way, at four slots and four rows (section Pooling engine rules), and so
are the Adagrad engine's state step, at four state words, and its response
credits (section Adagrad engine rules).

Each unit has a harness in ``formal/`` with its ``.sby`` file. The harness
instantiates the unit, drives every input from a free value, and constrains
the free values by assumptions that follow the unit interfaces of the
Microarchitecture page. Run the checks with::

    make formal

It runs the default jobs below in parallel, one a core unless you set
``FORMAL_PARALLEL``, and writes each job's folder and log under
``build/formal``. It ends with a table of each job's mode, depth, result,
wall-clock time and CPU time, the CPU time of all jobs, and a count of passed
and failed jobs. The CPU time is the one that SymbiYosys reports for the job,
which includes its solvers.
A job passes only when SymbiYosys reports PASS. A check that finds a
counterexample, a cover point that is not reached, a proof that is not
decided, a job that runs past its time-out (``FORMAL_TIMEOUT``, 1,200 s by
default) and a job that cannot
start all fail. To run one job, name it, for example ``make formal
FORMAL_JOBS=mshr:check``.

.. list-table:: Formal jobs
   :header-rows: 1

   * - Job
     - Engine
     - What it runs
   * - ``tagpipe:prove``, ``mshr:prove``, ``wbuf:prove``
     - ``smtbmc bitwuzla``
     - the unit's rules and the invariants of section Invariants for the
       proofs by k-induction, without a bound
   * - ``mshr:check``
     - ``abc bmc3``
     - the MSHR rules as bounded model checks (BMC) from reset, for the rules
       that ``mshr:prove`` leaves out
   * - ``tagpipe:check``, ``wbuf:check``
     - ``smtbmc bitwuzla``
     - the unit's rules and invariants as BMC from reset. Not in the default
       jobs, because the prove jobs decide the same rules without a bound
   * - ``tagpipe:cover``, ``mshr:cover``, ``wbuf:cover``
     - ``smtbmc bitwuzla``
     - cover points that show the rules' triggers and the error paths are
       reached, and that the assumptions allow a trace of the full depth
   * - ``mshr:bound``
     - ``abc bmc3``
     - the retirement bound as BMC from reset, in the bounded environment of
       section Retirement bounds
   * - ``wbuf:bound``
     - ``abc scorr; bmc3``
     - the same. ABC first merges the registers and gates that signal
       correspondence proves equal in every reachable state, then runs the BMC
   * - ``mshr:reach``, ``wbuf:reach``
     - ``smtbmc yices``
     - the cover point of the full depth alone, in the bounded environment,
       without the rules. It shows that the assumptions of the bound job allow
       a trace of its full depth. This is needed because ``abc bmc3``, unlike
       ``smtbmc``, does not check that the assumptions can still be met
   * - ``mshr:boundcover``, ``wbuf:boundcover``
     - ``smtbmc yices``
     - the cover points in the bounded environment, among them an entry freed
       after a hold close to the bound. Not in the default jobs. One run of
       ``mshr:boundcover`` with a time-out of 660 s reached the four error
       cover points by step 22 and stopped at step 50 without reaching the
       hold close to the bound or the full depth, so it failed.
       ``wbuf:boundcover`` was not run
   * - ``pool_rob:prove``, ``pool_grad:prove``
     - ``smtbmc bitwuzla``
     - the reorder ring's and the gradient buffer's rules and invariants by
       k-induction, without a bound (section Pooling engine rules)
   * - ``pool_rob:cover``
     - ``smtbmc yices``
     - cover points of the reorder ring harness and its full depth
   * - ``pool_grad:cover``
     - ``smtbmc bitwuzla``
     - cover points of the gradient buffer harness and its full depth
   * - ``pool_rob:check``, ``pool_grad:check``
     - ``abc bmc3``
     - the same rules and invariants as BMC from reset to depth 24. Not in the
       default jobs, because the prove jobs decide them without a bound
   * - ``ada_state:prove``, ``ada_credit:prove``
     - ``smtbmc bitwuzla``
     - the Adagrad engine's state step rules at four state words and its
       response credit rules, with their invariants, by k-induction, without
       a bound (section Adagrad engine rules)
   * - ``ada_state:cover``
     - ``smtbmc yices``
     - cover points of the state harness, among them forwarding at each
       in-flight distance, poison from the store and by forwarding, and both
       fences, and its full depth of 42
   * - ``ada_credit:cover``
     - ``smtbmc bitwuzla``
     - cover points of the credit harness and its full depth of 16

A rule marked unbounded holds in every state reachable from reset. The prove
job of depth k checks the rules and invariants by BMC for k steps from reset
(the base case), and shows that k consecutive steps on which they all hold
are always followed by a step on which they hold (the induction step). The
induction step starts from any state, reachable or not, so the rules alone are
not inductive. The invariants of section Invariants for the proofs rule out
the unreachable states that break them, and are proved in the same job.
``abc pdr``, which the prove jobs ran before, decided none of the rules
without these invariants.

A rule marked bounded is checked by BMC only. A BMC of depth N, as SymbiYosys
counts it, shows that no trace from reset breaks the rule within that many
steps. A clocked rule is checked on the values before each clock edge, so the
last state checked is that of step N - 2. Slots are four cycles apart, so a
depth of 24 covers five slots.

.. list-table:: Rules and results (``make formal``)
   :header-rows: 1

   * - Rule
     - Unit
     - SVA name
     - Kind
     - Engine
   * - A key is resident in at most one way
     - tagpipe
     - ``TagKeyInOneWay``
     - unbounded, k-induction
     - smtbmc bitwuzla
   * - A key with an open MSHR is not also resident
     - tagpipe
     - ``TagPendingNotResident``
     - unbounded, k-induction
     - smtbmc bitwuzla
   * - The decision compares the keys that retirements placed
     - tagpipe
     - ``TagReadAgrees``
     - unbounded, k-induction
     - smtbmc bitwuzla
   * - No MSHR is allocated for a key that has an open one
     - tagpipe
     - ``TagAllocOneOpenPerKey``
     - unbounded, k-induction
     - smtbmc bitwuzla
   * - A merge goes into the open MSHR of its key
     - tagpipe
     - ``TagMergeIntoOpen``
     - unbounded, k-induction
     - smtbmc bitwuzla
   * - Allocation only inside the tenant's way mask
     - tagpipe
     - ``TagAllocInMask``
     - unbounded, k-induction
     - smtbmc bitwuzla
   * - A victim never has an open MSHR, so never merged waiters
     - tagpipe
     - ``TagVictimNotPending``
     - unbounded, k-induction
     - smtbmc bitwuzla
   * - A victim way is not reserved by another MSHR
     - tagpipe
     - ``TagVictimNotReserved``
     - unbounded, k-induction
     - smtbmc bitwuzla
   * - At most one open MSHR per key
     - mshr
     - ``MshrOneOpenPerKey``
     - unbounded, k-induction
     - smtbmc bitwuzla
   * - The key match names the open MSHR of the key, or none
     - mshr
     - ``MshrMatchTruthful``
     - unbounded, k-induction
     - smtbmc bitwuzla
   * - No allocation for a key that has an open MSHR
     - mshr
     - ``MshrAllocNoOpenOfKey``
     - unbounded, k-induction
     - smtbmc bitwuzla
   * - A merge goes into an open MSHR of its key
     - mshr
     - ``MshrMergeIntoOpen``
     - unbounded, k-induction
     - smtbmc bitwuzla
   * - No tenant reserves an MSHR at or above its cap, unless below its minimum
     - mshr
     - ``MshrReserveWithinCap``
     - unbounded, k-induction
     - smtbmc bitwuzla
   * - No AR of a key before the awaited write of the key has its B, nor after that B failed
     - mshr
     - ``MshrNoReadBeforeWriteDone``
     - bounded, depth 24
     - abc bmc3
   * - An MSHR allocated from a write-back entry waits for no write
     - mshr
     - ``CopyWaitsForNoWrite``
     - unbounded, k-induction
     - smtbmc bitwuzla
   * - A retirement taken carries the MSHR's current fill error
     - mshr
     - ``TakenErrorCurrent``
     - bounded, depth 24
     - abc bmc3
   * - An MSHR gains no error once its retirement is taken
     - mshr
     - ``NoErrorAfterTaken``
     - bounded, depth 24
     - abc bmc3
   * - An MSHR allocated by cycle 7 is held at most 48 cycles (bounded environment)
     - mshr
     - ``MshrHeldInLimit``
     - bounded, depth 58
     - abc bmc3
   * - One live write-back entry per key
     - wbuf
     - ``WbufOneLivePerKey``
     - unbounded, k-induction
     - smtbmc bitwuzla
   * - Of two entries of one key the older is superseded
     - wbuf
     - ``WbufOlderSuperseded``
     - unbounded, k-induction
     - smtbmc bitwuzla
   * - The key probe reports the newest write of the key still awaiting B
     - wbuf
     - ``WbufProbeShowsWrite``
     - unbounded, k-induction
     - smtbmc bitwuzla
   * - At most one write of a key between AW and B
     - wbuf
     - ``WbufOneWriteOfKeyInFlight``
     - unbounded, k-induction
     - smtbmc bitwuzla
   * - Writes of one key complete in allocation order
     - wbuf
     - ``WbufWritesOfKeyInOrder``
     - unbounded, k-induction
     - smtbmc bitwuzla
   * - A completion only for a write that is pending
     - wbuf
     - ``WbufDoneForPendingWrite``
     - unbounded, k-induction
     - smtbmc bitwuzla
   * - A write-back entry allocated by cycle 4 is held at most 40 cycles (bounded environment)
     - wbuf
     - ``WbufHeldInLimit``
     - bounded, depth 47
     - abc scorr, then bmc3

In ``make formal`` every prove job was decided (proved), no check found a
counterexample and every cover point was reached. A job checks all the rules
of its unit at once, except that the bound jobs check only the hold rule and
``mshr:prove`` leaves out the rules that stay bounded. The three error
assertions of ``bzt_mshr`` are checked in ``mshr:check`` and left out of
``mshr:bound``, because with them steps 28 and 29 of the bound job alone
took over two minutes under ``smtbmc yices``, its former engine.

The write-back cap of a tenant is not a formal rule.

Engines and run time
~~~~~~~~~~~~~~~~~~~~

The engine of each job was chosen by its CPU time. Each candidate ran as a
job of its own from a copy of the ``.sby`` file that changed only the engine
or the assertions kept, under ``taskset -c 2-7`` on the eight-core machine,
while other work kept the load average between 10 and 30. The figures are the
CPU seconds that SymbiYosys reports for the job. Wall-clock times under that
load say little and are not compared. A candidate that had fallen far behind
the chosen engine at the same step was stopped and is listed with the step it
had reached. Its CPU time is that of its processes when stopped, as the
operating system counted it. The former engines of the prove jobs and of
``mshr:bound`` were not run again, and their figures come from the earlier
run of ``make formal FORMAL_PARALLEL=3`` with the former default jobs, at a
load average of about 43 (1,991 CPU seconds in all).

.. list-table:: Engine trials (CPU seconds)
   :header-rows: 1

   * - Job
     - Engine, and the rules kept where not all
     - Result
     - CPU seconds
   * - ``tagpipe:prove``
     - ``smtbmc yices`` (earlier run)
     - pass
     - 194
   * - ``tagpipe:prove``
     - ``smtbmc bitwuzla``
     - pass
     - 26
   * - ``wbuf:prove``
     - ``smtbmc yices`` (earlier run)
     - pass
     - 323
   * - ``wbuf:prove``
     - ``smtbmc bitwuzla``
     - pass
     - 29
   * - ``mshr:bound``
     - ``smtbmc yices`` (earlier run)
     - pass
     - 314
   * - ``mshr:bound``
     - ``abc bmc3``
     - pass
     - 12
   * - ``wbuf:bound``
     - ``abc bmc3``
     - pass
     - 437, and 419 in a second run beside the next
   * - ``wbuf:bound``
     - ``abc scorr; bmc3``
     - pass
     - 310, and 250 in a second run beside the former
   * - ``wbuf:bound``
     - ``abc scorr; bmc3 -g`` (Glucose)
     - pass
     - 327
   * - ``wbuf:bound``
     - ``abc scorr; dc2; bmc3``
     - stopped in step 46
     - 171
   * - ``wbuf:bound``
     - ``abc bmc3 -c`` (CaDiCaL)
     - stopped in step 46. It took four times as long as plain ``abc bmc3``
       to reach step 45
     - 93
   * - ``mshr:check``
     - ``abc bmc3``
     - pass
     - 338
   * - ``mshr:check``
     - ``abc scorr; bmc3``
     - pass
     - 357
   * - ``mshr:check``
     - ``abc bmc3 -g`` (Glucose)
     - pass
     - 286
   * - ``mshr:check``
     - ``smtbmc yices``
     - stopped in step 21, after 229 CPU s in the solver. ``abc bmc3`` had
       passed step 21 within 176 CPU s
     - not counted
   * - ``mshr:check``
     - ``abc bmc3``, ``MshrNoReadBeforeWriteDone`` only
     - pass
     - 22
   * - ``mshr:check``
     - ``abc bmc3``, ``TakenErrorCurrent`` and ``NoErrorAfterTaken`` only
     - stopped in step 22, after 185 CPU s to step 21, where all rules
       together had taken 92 CPU s to step 20
     - 196
   * - ``mshr:reach``
     - ``smtbmc yices``
     - pass
     - 20
   * - ``wbuf:reach``
     - ``smtbmc yices``
     - pass
     - 209
   * - ``wbuf:reach``
     - ``smtbmc bitwuzla``
     - stopped in step 26, which Yices passed in a few seconds
     - 70

Bitwuzla proves both long induction proofs in about a tenth of Yices's CPU
time. ``abc bmc3`` takes the MSHR bound from 314 to 12 CPU seconds, where
``smtbmc`` spent most of its time. On ``wbuf:bound`` signal correspondence
(``scorr``) before the BMC saved 29% in separate runs and 40% in two runs
side by side, so it is kept. One job's CPU time varies with the load. The
former ``wbuf:bound`` took 437 and 419 CPU seconds here and 619 in the
earlier run, and ``mshr:check`` 338 in its trial and 275 in the run below,
so a gain of less than a quarter in one run is not taken as real. For that reason ``mshr:check`` stays on plain ``abc bmc3``,
although Glucose took 16% less in its one run. ``mshr:cover``,
``tagpipe:cover`` and ``wbuf:cover`` keep Bitwuzla, and ``mshr:prove``
changed to it with the other prove jobs.

No job is split. In ``mshr:check`` the rule ``MshrNoReadBeforeWriteDone``
alone takes 22 CPU seconds, but the two error rules alone were slower than
all the rules together, so a split by rule adds CPU time and leaves the
longest job as long. A split by depth range does not help either, because
each part of a BMC must still unroll from reset, and the last step of each
bounded job (step 46 of ``wbuf:bound``, steps 22 and 23 of ``mshr:check``)
takes most of its time. The default jobs instead start longest first, so
that on two cores the two bounded checks run side by side from the start and
the short jobs fill in behind them.

The run below is one run of the default jobs with ``make formal
FORMAL_PARALLEL=2 FORMAL_TIMEOUT=3000`` under ``taskset -c 2-7``, two jobs at
a time while other work kept the load average between 13 and 18. The two
cores kept for two-core measurements were busy, so the run stands in for a
two-core machine. The time-out was raised because the load stretches wall
time, and CI keeps the default of 1,200 s. The run took 486 s of wall time
and 921 CPU seconds, against 1,991 CPU seconds for the former default jobs
in the earlier run. Started longest first, the jobs kept both cores busy to
within 12 s of the end. ``mshr:check`` is the longest job, at 289 of
the 486 s, and ``wbuf:bound`` and ``wbuf:reach`` ran one after the other
beside it.

.. list-table:: Run times (``make formal FORMAL_PARALLEL=2``)
   :header-rows: 1

   * - Job
     - Engine
     - Depth
     - Seconds
     - CPU seconds
   * - ``mshr:check``
     - ``abc bmc3``
     - 24
     - 289
     - 275
   * - ``wbuf:bound``
     - ``abc scorr; bmc3``
     - 47
     - 247
     - 233
   * - ``wbuf:reach``
     - ``smtbmc yices``
     - 47
     - 202
     - 197
   * - ``wbuf:cover``
     - ``smtbmc bitwuzla``
     - 24
     - 74
     - 71
   * - ``mshr:cover``
     - ``smtbmc bitwuzla``
     - 24
     - 29
     - 27
   * - ``tagpipe:cover``
     - ``smtbmc bitwuzla``
     - 24
     - 17
     - 16
   * - ``wbuf:prove``
     - ``smtbmc bitwuzla``
     - 8
     - 23
     - 25
   * - ``tagpipe:prove``
     - ``smtbmc bitwuzla``
     - 7
     - 26
     - 27
   * - ``mshr:reach``
     - ``smtbmc yices``
     - 58
     - 23
     - 21
   * - ``mshr:prove``
     - ``smtbmc bitwuzla``
     - 8
     - 15
     - 16
   * - ``mshr:bound``
     - ``abc bmc3``
     - 58
     - 14
     - 13

``wbuf:reach`` is new and takes a fifth of the CPU time, because Yices needs
most of it to find a trace through the last step. The jobs ``tagpipe:check``
and ``wbuf:check``, outside the default jobs, were not run again.

Invariants for the proofs
~~~~~~~~~~~~~~~~~~~~~~~~~

The invariants below are what the prove jobs need besides the rules. Each is
an assertion, proved with the rules, and none restricts the environment. The
ones written as rules in ``dv/checkers/`` run in the simulator with the
rules, in the unit tests and in every top-level test. The harness invariants
relate the harness's own models of the neighbouring units to the unit. They
have no counterpart in the simulator, where those units are real, and are
proved only.

The checkers compare keys only in the cycles where they can change, which
keeps the simulator fast. The proof harnesses bind the checkers with
``FullCheck`` set, so that ``TagKeyInOneWay``, ``TagPendingNotResident``,
``MshrOneOpenPerKey``, ``WbufOneWriteOfKeyInFlight`` and the invariants are
evaluated in every cycle, because an induction step starts from any state.

.. list-table:: Invariants of the checkers (simulator and proofs)
   :header-rows: 1

   * - Invariant
     - Unit
     - SVA name
   * - The tag RAM holds the key placed in every valid way, except a key
       placed in the last three cycles, which the RAM takes three cycles after
       the retirement
     - tagpipe
     - ``TagRamHoldsResident``
   * - Open MSHRs have distinct keys
     - tagpipe
     - ``TagOneOpenPerKey``
   * - Open MSHRs that reserved a way reserved distinct ways
     - tagpipe
     - ``TagOpenWaysDistinct``
   * - The way of every open MSHR is built and reserved
     - tagpipe
     - ``TagOpenWayReserved``
   * - As many ways are reserved as open MSHRs hold
     - tagpipe
     - ``TagReservedByOpen``
   * - No way above the built ways is valid or reserved
     - tagpipe
     - ``TagOnlyBuiltWays``
   * - A resident key sits in the set that its hash selects
     - tagpipe
     - ``TagResidentInHashedSet``
   * - An open MSHR names the set that its key hashes to
     - tagpipe
     - ``TagOpenInHashedSet``
   * - Every valid MSHR belongs to a tenant of the block
     - mshr
     - ``MshrTenantInRange``
   * - The quota's count of each tenant is its valid MSHRs plus its
       reservations not yet decided
     - mshr
     - ``MshrQuotaCountsHeld``
   * - No tenant holds more reservations than MSHRs, and all tenants together
       hold at most the pool
     - mshr
     - ``MshrHeldInPool``
   * - An open MSHR has no retirement acknowledged
     - mshr
     - ``MshrOpenNotRetired``
   * - The MSHR offered for allocation is unused
     - mshr
     - ``MshrOfferUnused``
   * - An MSHR is offered while any reservation is outstanding
     - mshr
     - ``MshrOfferWhileReserved``
   * - The tracker's busy writes are the pending writes, with their keys and
       AW flags. A completion names a busy write that waits for no older one,
       and no write past its AW waits or is idle
     - wbuf
     - ``WbufTrackerAgrees``
   * - A write in the pick or request stage belongs to an unsent entry and to
       a busy tracker with no AW that waits for nothing, and the two stages
       hold different writes
     - wbuf
     - ``WbufRequestsFree``
   * - A sent entry was picked, and a picked entry is complete and not
       poisoned. An unsent entry holds a busy tracker of its key that names
       it, shares it with no other unsent entry, and is picked exactly when
       its write is in a request stage or past its AW
     - wbuf
     - ``WbufEntriesTracked``
   * - The allocation order of pending writes is a strict total order
     - wbuf
     - ``WbufPendingOrder``
   * - The newest write of a key has no newer write of the key pending. A
       write with an older write of its key busy waits, before its AW, for the
       newest of them
     - wbuf
     - ``WbufKeyWritesChained``

.. list-table:: Harness invariants (proofs only)
   :header-rows: 1

   * - Harness
     - Invariant
   * - tagpipe
     - The harness's MSHR table is the checker's record of open MSHRs, with
       the same keys, sets and ways
   * - tagpipe
     - Resident and open keys lie in the key range that slots use
   * - tagpipe
     - The slot pipeline holds at most one slot, at the stage that the slot
       spacing counter gives
   * - mshr
     - The checker's count of each tenant's reservations is the number of
       its requests between reservation and decision
   * - mshr
     - The slot and retirement pipelines hold at most one slot, and a
       retirement on its way to the acknowledgement names a valid, closed
       MSHR with no retirement acknowledged
   * - wbuf
     - The writes in the AXI model's W order and those owed a B are exactly
       the tracker's busy writes past their AW, less one completing. A write
       in the W order belongs to a valid unsent entry, and no unsent entry
       holds a write owed a B
   * - wbuf
     - The W beats read and not yet taken are the next beats of the head
       write, and the W FIFO's pointers agree with its count
   * - wbuf
     - Every copy-in beat written or waiting in a skid was sent, and an
       entry freed had all four beats sent

The wbuf harness can send a copy-in beat from each source for one bank while
that source's skid is full, which loses a beat and leaves the entry
incomplete. The unit's own assertion ``CopySkidNoOverflow`` forbids this, but
it is not part of the proofs. The harness is therefore looser than the unit
interface there, which adds traces but removes none, and the copy-in
invariant states only that the beats written were sent.

The unit test ``tb_tagpipe`` places keys in sets of its own choice rather
than by their hash, so its file list defines ``BZT_TAGPIPE_FREE_SETS`` and
the two hashed-set invariants are off in that test only.

The rules below stay bounded, at the depth of their job:

* ``MshrNoReadBeforeWriteDone``, ``TakenErrorCurrent`` and
  ``NoErrorAfterTaken`` (``mshr:check``, depth 24). An induction step finds
  states in which the harness's count of R and forwarded beats disagrees with
  the beats that the fill buffer has settled, so that a beat or an error
  arrives for an MSHR whose fill is done, or in which the fill buffer settles
  beats of an MSHR that has not sent its AR. Making them inductive needs
  invariants that follow each beat through the fill buffer and the replay,
  which were not written.
* ``MshrHeldInLimit`` (``mshr:bound``, depth 58) and ``WbufHeldInLimit``
  (``wbuf:bound``, depth 47). A hold bound counts cycles per entry in the
  bounded environment, and an induction step starts from any count. Bounding
  every hold counter by the state of its entry was not attempted.

Retirement bounds
~~~~~~~~~~~~~~~~~

The hold of an entry is the number of cycles in which it is valid, from the
cycle after its allocation to the cycle it is freed. The hold depends on
how fast the rest of the block answers, so the bound is stated for an
environment limited by two figures: the latency L and the stall K. In
the proofs L is 6 and K is 0.

.. list-table:: Environment of the bound jobs
   :header-rows: 1

   * - Unit
     - Assumption
   * - mshr
     - the four R beats of a fill arrive within L cycles of its AR handshake
   * - mshr
     - the four forwarded beats of an MSHR allocated from a write-back entry
       arrive within L cycles of the allocation
   * - mshr
     - the write an MSHR waits for is done within L cycles of the allocation
   * - mshr
     - AR ready, the replay's response, payload and gradacc ready and the
       tenant's write-back entry offer are never low for more than K cycles
       in a row. The offer falls only in the cycle after a slot
   * - mshr
     - the data array reads a final row placed in a way oldest first, and its
       read port idles at most K cycles while a row waits
   * - mshr
     - a slot starts at most K cycles after the slot timer allows it
   * - wbuf
     - the four copy-in beats of an entry arrive within L cycles of its
       allocation
   * - wbuf
     - the B of a write arrives within L cycles of its last W beat
   * - wbuf
     - AW and W ready are never low for more than K cycles in a row
   * - wbuf
     - no copy-in beat is poisoned, no B carries an error, and the poison
       store is neither probed nor cleared

The MSHR bound is checked with errors. R beats may fail, forwarded beats may
be poisoned and every write completion may carry an error, in any cycle the
interface allows. An MSHR allocated from a write-back entry waits for no
write, so it retires by its outcome and must be freed even when the write of
that entry later fails on B. The ``mshr:cover`` job shows three MSHRs freed
within 24 steps: one whose fill had a failed R beat, one whose awaited write
failed, and one allocated from a write-back entry whose write failed.

The write-back bound is checked with probes of any key in every slot,
including the key of the previous slot. A write-back entry stops matching
probes once its last W beat has left, so a run of probes no longer extends
its hold, and the bound of 40 cycles holds at depth 47 without the former
assumption. The error paths of wbuf are still left out of the bound job.
With poisoned copy-in beats, B errors and free probes and clears of the
poison store allowed, step 46 of ``wbuf:bound`` was not decided after 18
minutes, while the whole job without them took 634 s in the same run, so
the job would not finish within the run time of ``make formal``.
The ``wbuf:check`` and ``wbuf:cover`` jobs do drive errors and the poison
store, and ``wbuf:cover`` shows an entry freed after a poisoned copy-in, an
entry freed after a failed write, and a probe that hits a poisoned key.

The bound is derived from the stage rules of the Microarchitecture page, with
N\ :sub:`m` MSHRs, N\ :sub:`r` response rows and N\ :sub:`e` write-back
entries. For an MSHR:

.. list-table:: MSHR hold terms
   :header-rows: 1

   * - Term
     - Value
     - Reason
   * - wait before the fill
     - max(L + K, R + C)
     - the awaited write, or a closed MSHR of the key, which is freed only
       after its replay and copy
   * - AR and fill
     - K + 1 + L
     - AR handshake, then the last R beat
   * - replay or retirement, R or T
     - max(R, T)
     - R = N\ :sub:`r` (4 (K + 1) + 3): every outstanding waiter's four
       beats, and gradacc's three cycles for a waiter behind an update.
       T = N\ :sub:`m` (4 + K) + 3: one retirement per slot
   * - copy, C
     - 4 (K + 1) N\ :sub:`m`
     - four reads of each final row, oldest first
   * - hand-offs
     - 2
     - final flag and free

B\ :sub:`mshr` = max(L + K, R + C) + K + 1 + L + max(R, T) + C + 2. For a
write-back entry, B\ :sub:`wbuf` = L + (N\ :sub:`e` - 1) (5 (K + 1) + L) +
(K + 1) (4 N\ :sub:`e` + 1) + 12: the copy-in, the AW, W and B of every older
write of the key, its own AW and W behind those of all other entries, and 12
cycles for a forward to an MSHR allocated from it and a probe's hold. At the
proof size (N\ :sub:`m` = N\ :sub:`r` = N\ :sub:`e` = 4, L = 6, K = 0)
these give 97 and 68 cycles.

The proofs check tighter figures, 48 cycles for an MSHR and 40 for a
write-back entry, which imply the derived bounds at that size for the entries
that the depth reaches. Only the figures at the proof size are checked, and
the derivation at other sizes is not.

.. list-table:: Retirement bound results
   :header-rows: 1

   * - Unit
     - Bound checked
     - Depth
     - Entries checked
     - Result
   * - mshr
     - 48 cycles
     - 58
     - allocated by cycle 7, so only the first MSHR (cycle 5)
     - no counterexample, with errors. At depth 64, in the former
       environment without errors, the MSHR allocated in cycle 8 was not
       decided after 10 minutes
   * - wbuf
     - 40 cycles
     - 47
     - allocated by cycle 4, so only the first entry
     - no counterexample, with probes of any key in every slot. Step 46
       takes nearly all of the job's time. At depth 50, in the former environment, steps 47
       to 49 were not decided, and smtbmc with yices, bitwuzla or boolector
       was slower than abc bmc3

A bound job is a BMC from reset. The first MSHR can be allocated in cycle 5
and the first write-back entry in cycle 4, and a rule is checked up to step
N - 2, so the bound is checked for every entry allocated up to cycle N - B - 3
(the column Entries checked). A hold above the bound from an entry allocated
later is not seen. ABC's ``bmc3`` does not check that the assumptions can
still be met, so a bound job could pass because no trace reaches its last
steps. The jobs ``mshr:reach`` and ``wbuf:reach`` rule this out. Each reaches
the cover point of the full depth in the bounded environment of its unit,
which shows that the environment allows a trace of that depth. The longest holds found came from entries allocated in the
first two slots, when other entries were allocated in the following slots.

To show that the bound jobs can fail, copies of the ``.sby`` files with
smaller bounds were run once, and each fails. These runs used the former
environment, without errors in ``mshr`` and with no two request slots in a
row probing one key in ``wbuf``, and were not repeated. The present
environment only drops assumptions, so it still allows the traces they found:

* ``mshr`` with a bound of 40 at depth 56 fails at step 50. The MSHR
  allocated in cycle 8 is held 41 cycles: its four waiters replay from cycle
  21 to 47, because a waiter behind an update of the same beat waits for the
  update's result from gradacc, and its copy to the way follows. A bound of 32
  at depth 48 fails at step 42 in the same way.
* ``wbuf`` with a bound of 32 at depth 40 fails at step 38 after three
  minutes. The entry allocated in cycle 4 is held 33 cycles and is freed
  after two entries allocated after it, while the W beats of all three and
  the copy-in of a fourth share the cycles from 16 to 37. A bound of 24 fails
  at step 30 in an earlier run.

``mshr:bound`` moved from ``smtbmc yices`` to ``abc bmc3``, so the copy with
a bound of 32 at depth 48 was run again in the present environment with
``abc bmc3``. It fails at step 42, as before, and ``smtbmc`` replays the trace
to the same failed assertion (431 CPU seconds). The copy with a bound of 40 at
depth 56 passed every step up to 49 within seconds under ``abc bmc3`` and had
not decided step 50 when it was stopped after 17 minutes. ``wbuf:bound`` kept
``abc bmc3`` with signal correspondence added, and its copies with smaller
bounds were not run again.

``abc pdr`` was tried on each bound alone in the bounded environment for five
minutes, and earlier on each bound together with its unit's rules for six
minutes (mshr) and two minutes (wbuf). None decided, so no bound is proved
unbounded.

In the simulator the checkers take the same bound from parameters
``EnvLatency`` (L), ``EnvStall`` (K) and ``RetireBound``. With L given and
``RetireBound`` zero they compute B\ :sub:`mshr` or B\ :sub:`wbuf` from L, K
and their sizes. The bind files leave L at zero, which selects the loose
limit ``HeldLimit`` of 50,000 cycles, because no simulation environment
meets the assumptions: the ``mshr`` and ``wbuf`` unit tests drop ready at
random with no limit on the run and send errors, the ``mshr`` test answers R
beats out of order 3 to 40 cycles apart, and the top-level memory takes 80 to
400 cycles. The
bound is therefore checked only by the proofs. The harnesses bind the same
checkers with L, K and the bound of the job.

Pooling engine rules
~~~~~~~~~~~~~~~~~~~~

The reorder ring (``bzt_pool_rob``) and the gradient row buffer
(``bzt_pool_cmd_grad``) of the pooling engine each have a checker in
``dv/checkers/``, ``bzt_pool_rob_rules`` and ``bzt_pool_grad_rules``. The
bind files ``bzt_pool_rob_bind.sv`` and ``bzt_pool_grad_bind.sv`` bind them to
every instance, and their port lists ``bzt_pool_rob_ports.svh`` and
``bzt_pool_grad_ports.svh`` are shared with the harnesses
``formal/pool_rob.sv`` and ``formal/pool_grad.sv``. In the simulator the ring's
rules run in the rob and lane chain unit tests, the review tests, the engine
tests, the measurement tests and the system tests ``pool_sys_*``, and the
buffer's rules in the cmd unit tests and in the same tests of the training
top. The inference top has no gradient buffer, so its file lists bind the
ring's rules alone.

Each checker keeps its own copy of the ring or the buffer, built from the
unit's ports and from the unit's decisions (a response taken, a beat written,
a drain started, a row freed), and compares the unit with it. The proofs take
each unit with its beat banks, which are the shared ``bzt_queued_bank``. Every rule
below is proved without a bound by ``pool_rob:prove`` or ``pool_grad:prove``,
by k-induction of depth 3, with the ring at four slots (``NumSlots`` 4) and
the buffer at its four rows. The two bounds of the table, three cycles each,
are proved without a depth limit too, because an invariant bounds each wait
counter by the cycles left of the work that holds it up.

.. list-table:: Reorder ring and gradient buffer rules (``make formal``)
   :header-rows: 1

   * - Rule
     - Unit
     - SVA name
   * - A slot is allocated at the tail of the ring, only once rob and the
       rules hold it free or in the cycle of its own free pulse, and with an
       id inside the ring
     - rob
     - ``PoolRobAllocFree``
   * - The ring holds at most ``NumSlots`` slots
     - rob
     - ``PoolRobHeldInRing``
   * - No allocation in the cycle after ``rec_block_o``
     - rob
     - ``PoolRobRecordPortFree``
   * - A lookup response is taken only by a lookup slot waiting for its
       response, and an update response only by a waiting update slot, so
       that every issued slot takes at most one response
     - rob
     - ``PoolRobTakeWaiting``, ``PoolRobUpdateTakeWaiting``
   * - At most one response is taken in a cycle
     - rob
     - ``PoolRobOneTake``
   * - A response beat is written only into a lookup slot waiting for its
       response
     - rob
     - ``PoolRobWriteWaiting``
   * - Rob's state of every slot agrees with the rules' copy. A slot is issued
       only while it waits or its taken response completes, and complete only
       after its response was taken, or from its allocation for an empty or
       refused entry, so that no slot completes twice
     - rob
     - ``PoolRobStatesAgree``
   * - Slots drain in ring order, each only once complete
     - rob
     - ``PoolRobDrainInOrder``
   * - A drain gives four beats in a row, each with its slot's record, the
       bag's status so far and, for a lookup, the data of the response taken
     - rob
     - ``PoolRobDrainBeats``
   * - A slot is freed only after the last bank read of its drain, in the
       cycle of its fourth drain beat, and ``slot_free_o`` pulses once for
       each drain
     - rob
     - ``PoolRobFreeAfterDrain``, ``PoolRobFreePulse``
   * - ``row_err_o`` reports the row error of each lookup or update slot
       drained, with its tag, table, row and bag id, in the cycle after the
       drain starts
     - rob
     - ``PoolRobRowError``
   * - A complete head slot whose output credits are at hand starts its
       drain within 3 cycles
     - rob
     - ``PoolRobDrainWithin``
   * - Output credits stay between zero and their start value
       (``OutQueueBeats``, 20), and the credits held plus those spent and not
       yet returned make up the start value
     - rob
     - ``PoolRobCreditsInRange``, ``PoolRobCreditsCounted``
   * - The buffer takes no beat beyond its 16, and ``grad_rows_o`` counts the
       rows begun and not yet freed
     - cmd
     - ``PoolGradRoom``, ``PoolGradRowsReported``
   * - ``grad_present_o`` is high only while the next backward bag's row has
       all four beats taken on the port and fewer than four bags wait for
       their release
     - cmd
     - ``PoolGradPresentWhole``
   * - Rows are freed in order, from the head row
     - cmd
     - ``PoolGradFreeInOrder``
   * - A row is freed only for a release not yet used, only after its bag's
       last entry, and only after the last payload read of the bag's last
       update, never in the cycle in which an update of its bag is taken
     - cmd
     - ``PoolGradFreeAfterRelease``, ``PoolGradFreeAfterBag``,
       ``PoolGradFreeAfterReads``
   * - A release frees its row within 3 cycles
     - cmd
     - ``PoolGradFreeWithin``
   * - A payload read returns the beat that the gradient port gave for that
       row and beat
     - cmd
     - ``PoolGradReadData``

Together the release rules free each row exactly once: never without a
release that has not yet freed a row, and within three cycles of each
release. The checkers also state three rules of the environment, which the
harnesses assume and the simulator checks: out returns an output credit only
for a beat already spent for (``PoolRobCreditReturnOwed``), issue takes a
backward entry only with ``grad_present_o`` high (``PoolGradTakenPresent``),
and it sends a release only for a bag whose last entry it has taken
(``PoolGradReleaseForBag``).

The data rules compare 512 bits in the simulator and the low two bits of each
beat in the proofs (``DataCheckW``). Two bits tell a beat apart from the one
it should have replaced, and the other bits take the same path. The harnesses
bind the checkers with that width and with the bounds of 3 cycles, which are
also the defaults of the bind files.

The harnesses drive every input from a free value and assume only what the
Pooling engine interface specification and the Pooling engine
microarchitecture state of the unit's neighbours.

.. list-table:: Assumptions of the pooling engine harnesses
   :header-rows: 1

   * - Harness
     - Assumption
   * - both
     - reset in the first cycle only
   * - rob
     - issue allocates in ring order, at most one slot a cycle, while it holds
       fewer than ``NumSlots`` slots, and never in the cycle after
       ``rec_block_o`` is high. It counts a slot free from the cycle of the
       slot's free pulse. Issue itself counts it free only a cycle later and
       allocates a cycle after its decision, so the harness also allows the
       earlier allocations that the rob and lane chain unit tests make
   * - rob
     - a record is a lookup, an update or an empty or refused entry. A lookup
       is forward and an update backward, a lookup or update has status OKAY
       and an empty or refused entry OKAY or DECERR. ``first`` is set on the
       entry after a ``last``, and the later entries of a bag keep its
       direction, format and bag id
   * - rob
     - every response beat is free: valid, tenant, tag, opcode, TLAST,
       status and data in every cycle
   * - rob
     - the tenant changes only while issue holds no slot, and not in a cycle
       in which issue decides an allocation, as csr takes a ``TENANT`` write
       only while the engine is idle
   * - rob
     - out returns an output credit only for a beat already spent for
   * - cmd
     - the gradient source holds a beat until it is taken, and TLAST marks
       every fourth beat
   * - cmd
     - issue takes an update or a bag's last entry only while
       ``grad_present_o`` is high, reads beats 0 to 3 of the update's row in
       the four cycles after it, and takes the next update no sooner than the
       cycle of the last read
   * - cmd
     - a release comes only while fewer releases than backward bags have
       been sent. This allows a release in any cycle after the bag's last
       entry, which includes the cycles that issue uses

The invariants below make the rules inductive. Each is an assertion, proved
in the same job, and none restricts the environment. Those of the checkers
also run in the simulator. The harness invariants name rob's and cmd's
registers, bank queues and RAMs, and are proved only.

.. list-table:: Invariants of the pooling engine checkers (simulator and proofs)
   :header-rows: 1

   * - Invariant
     - Unit
     - SVA name
   * - The held slots run from the oldest to the tail. The slot draining is
       the oldest, the next slot to drain follows it, and rob's head is that
       next slot
     - rob
     - ``PoolRobRingWindow``
   * - Every held slot has in rob the kind and status of the rules' copy, and
       a waiting slot is a lookup or update, a taken one a lookup
     - rob
     - ``PoolRobHeldAgree``
   * - A head slot counted as waiting is still complete with its credits at
       hand
     - rob
     - ``PoolRobWaitReady``

.. list-table:: Harness invariants of the pooling engine (proofs only)
   :header-rows: 1

   * - Harness
     - Invariant
   * - rob
     - issue's count and tail are the checker's
   * - rob
     - rob's drain registers, head pointers, bag status, row error and free
       pulse agree with the checker's drain, and the drain register holds the
       draining slot's record and bag status
   * - rob
     - the record register holds the head's record, and a record read under
       way is of the head. The record RAM holds the record of every held slot,
       and the head is held exactly when its record is in the register or
       being read
   * - rob
     - a complete head waits no longer than the rest of the drain before it
       and of its record read
   * - rob
     - a response under way belongs to a waiting lookup slot whose earlier
       beats were written, and rob's input register holds the beat the
       checker took
   * - rob
     - a bank queue holds at most one write, only in the cycle after a drain
       read of its bank, for a waiting or taken lookup slot, with the
       response under way past that beat. A taken lookup that is not yet
       complete has its beat 3 in the queue
   * - rob
     - every beat written holds the checker's data in its bank or queue, a
       taken lookup had all four beats written, and the drain's bank reads
       so far hold the draining slot's beats
   * - rob
     - the tenant differs from rob's registered tenant only while issue holds
       no slot
   * - cmd
     - the write position, head row, beat count, row count, open bags, held
       releases and next row follow the checker's counts of port beats, bags,
       releases and rows freed
   * - cmd
     - ``grad_present_o`` is its registered condition, the read row and read
       state follow the last update, and the row being read is whole
   * - cmd
     - a release waits no longer than the reads of the head row still to
       come
   * - cmd
     - a bank queue holds at most one write, only in the cycle after a read
       of its bank, with no write for that bank behind it
   * - cmd
     - a beat is marked written exactly when it was taken on the port and is
       neither in the input register nor in a queue. Every beat written holds
       the port's data, and a read's bank output holds the beat read

The bank queue invariants show, under these assumptions, that neither unit
ever holds a second write in a bank queue, although ``BankQueueDepth`` is 2.

``pool_rob:cover`` reaches a lookup drained to its fourth beat, a slot freed
from a full ring, a backward bag with an error status, a head waiting the
full 3 cycles, a write waiting in a bank queue, a fifth allocation, a length
error, a poisoned row, a drain held back for output credits (step 21), a
tenant change after traffic and a slot allocated in the cycle of its own free
pulse. ``pool_grad:cover`` reaches a row freed from a
full buffer, a beat of the second lap, a release waiting the full 3 cycles, a
write waiting in a bank queue, two releases held back and a bag done before
the previous bag's release. Both reach their full depth of 24.

To see that the proofs can fail, three copies of rob or cmd with a planted
fault were checked once with ``abc bmc3``. These faults were made on copies
and never in the product. Freeing a slot one beat early in its drain failed
at step 6, reading the drain's later banks from the head slot instead of the
draining one failed at step 9, and freeing a gradient row without holding it
back for an update's reads failed ``PoolGradFreeAfterReads`` at step 9. The
first two stopped on harness invariants before the rules.

Yosys keeps every bit of a word register or RAM that any bit of it feeds, so
the 512-bit beats of the banks, queues and input registers stayed in the
model although the rules read two bits of them. Both ``.sby`` files therefore
flatten the design, map the RAMs to registers and map the design to gates
(``techmap``) before the model is written, and the bits that no assertion
reads are then dropped. Before this step a BMC of the ring under ``smtbmc
bitwuzla`` took more than two minutes for step 15.

.. list-table:: Pooling engine engine trials (CPU seconds, one job at a time
                or two side by side, load average 19 to 38)
   :header-rows: 1

   * - Job
     - Engine and model
     - Result
     - CPU seconds
   * - ``pool_rob:prove``
     - ``smtbmc bitwuzla``, gates
     - pass
     - 36, and 29 in ``make formal``
   * - ``pool_rob:prove``
     - ``smtbmc yices``, gates
     - pass
     - 40 and 34
   * - ``pool_rob:prove``
     - ``smtbmc boolector``, gates
     - pass
     - 113
   * - ``pool_rob:prove``
     - ``smtbmc bitwuzla``, words
     - pass
     - 86
   * - ``pool_rob:prove``
     - ``abc pdr``, gates
     - stopped after 600 s of wall time, not decided
     - not counted
   * - ``pool_grad:prove``
     - ``smtbmc bitwuzla``, gates
     - pass
     - 13 and 12
   * - ``pool_grad:prove``
     - ``smtbmc yices``, gates
     - pass
     - 10 and 11
   * - ``pool_grad:prove``
     - ``smtbmc boolector``, gates
     - pass
     - 12
   * - ``pool_grad:prove``
     - ``smtbmc bitwuzla``, words
     - pass
     - 84
   * - ``pool_rob:cover``
     - ``smtbmc bitwuzla``, gates
     - pass
     - 26
   * - ``pool_rob:cover``
     - ``smtbmc yices``, gates
     - pass
     - 12 and 12
   * - ``pool_rob:cover``
     - ``smtbmc bitwuzla``, words
     - pass
     - 25
   * - ``pool_grad:cover``
     - ``smtbmc bitwuzla``, gates
     - pass
     - 13 and 14
   * - ``pool_grad:cover``
     - ``smtbmc yices``, gates
     - pass
     - 10 and 11
   * - ``pool_rob:check``
     - ``abc bmc3``, gates
     - pass, depth 24
     - 213
   * - ``pool_grad:check``
     - ``abc bmc3``, gates
     - pass, depth 24
     - 14

Yices halves the CPU time of ``pool_rob:cover``, so that job uses it. Its
gains on ``pool_grad:prove`` and ``pool_grad:cover`` are below a quarter, and
those jobs keep Bitwuzla with the other prove and cover jobs. The gate-level
model takes the prove jobs from 86 and 84 CPU seconds to 36 and 13.

``make formal FORMAL_JOBS="pool_rob:prove pool_grad:prove pool_grad:cover
pool_rob:cover" FORMAL_PARALLEL=2`` passed the four jobs in 46 s of wall time
and 76 CPU seconds, at a load average of about 20 on the eight cores. The
default jobs of ``make formal`` grow by these four jobs, about a tenth of the
CPU time of the others.

.. list-table:: Pooling engine run times (``make formal``, two jobs at a time)
   :header-rows: 1

   * - Job
     - Engine
     - Depth
     - Seconds
     - CPU seconds
   * - ``pool_rob:prove``
     - ``smtbmc bitwuzla``
     - 3
     - 32
     - 34
   * - ``pool_grad:prove``
     - ``smtbmc bitwuzla``
     - 3
     - 14
     - 13
   * - ``pool_grad:cover``
     - ``smtbmc bitwuzla``
     - 24
     - 14
     - 13
   * - ``pool_rob:cover``
     - ``smtbmc yices``
     - 24
     - 17
     - 16

The engine trials ran on rob and cmd with their own bank queues, before the
shared ``bzt_queued_bank`` replaced them, and on a harness whose issue
allocated a cycle later. The run times above are those of the shared bank and
the present harnesses.

With the checkers bound, ``make test TESTS='pool_*' TEST_JOBS=2`` ran the 112
runs of the 63 pooling engine tests, the system tests included, in 208 s of
wall time and 544 CPU seconds at a load average of about 20. 109 passed, and
the three runs of ``pool_first_cycle_own_credit`` failed as listed in
``dv/known_failures.txt``, on the issue unit's credit assertions alone. The
rob and review p3 tests also passed under Verilator (``make verilate``), as
``make coverage`` builds them. The cost of the
checkers in the simulator was not told apart from the load. Two runs of
``pool_stress``, ``pool_perf_fwd_slow`` and ``pool_chain`` on seed 1 took 6.5
and 5.4, 6.3 and 5.7, and 5.6 and 6.3 CPU seconds with the checkers, and 4.5
and 4.0, 6.8 and 6.6, and 7.5 and 4.5 without them.

Adagrad engine rules
~~~~~~~~~~~~~~~~~~~~

The state step of the Adagrad engine (``bzt_ada_state``) and its upstream
response credit count have a checker each in ``dv/checkers/``,
``bzt_ada_state_rules`` and ``bzt_ada_credit_rules``. The response credit
count lives in the issue unit (``bzt_ada_issue``), so the credit checker is
bound there. The bind files ``bzt_ada_state_bind.sv`` and
``bzt_ada_credit_bind.sv`` bind them to every instance, and their port lists
``bzt_ada_state_ports.svh`` and ``bzt_ada_credit_ports.svh`` are shared with
the harnesses ``formal/ada_state.sv`` and ``formal/ada_credit.sv``.
``dv/checkers/ada.f`` lists the four checker files. The unit file lists of
``ada_state``, ``ada_state_macros`` and ``ada_state_full`` name the state
files, and that of ``ada_issue`` the credit files. Both rules run in every
test that builds the engine's RTL top: through ``dv/ada/tb/smoke.f`` in
``ada_smoke`` and ``ada_smoke_full``, through ``dv/ada/tb/bench.f`` in every
test of the engine's harness ``tb_ada_top`` (rows, stress, fence, reset,
rate and latency, at full and layout size), and through
``dv/ada/sys/files.f`` in ``ada_sys`` and ``ada_sys_full``. The gate-level
list ``dv/ada/tb/gate.f`` binds neither, because the netlist has no units
to bind them to.

The state checker keeps a shadow of every state word: its value, its poison
bit and whether it is known. Every word is unknown after reset, because the
store's contents are. A word becomes known, with the new m and with the poison
bit set when the status is POISON, when a stepped update's result leaves on
``rate_o``, and a fence's words become known, clean and with the command's
value, at the end of the cycle of its ``done_o``. In the cycle after each stepped update
picks m, the checker compares the picked value and poison bit with the shadow
of the update's word. A word that is still unknown is not compared, since
any value is right for it, and the proof shows what such a read gives (below).

The testbench flips bits of quiet words through the backdoor, which the
checker cannot see. In the simulator the checker therefore lets a clean word
read from the store come back uncorrectable, when no earlier update of the
word writes at or after the read (``StoreFaults``). The proof harness binds
the checker with ``StoreFaults`` at 0, so there a clean word never reads
poisoned.

The credit checker keeps a ledger of the response credits received at the
tenant's bit on ``host_rsp_credit_i`` and not yet granted downstream on
``row_rsp_credit_o``. The ledger saturates at 1,023, far above the 255 that
issue holds, and a tenant change drops from it the credits that issue drops.
Own responses also spend a credit from issue's count, but they are not in the
ledger, so the proof shows that they never take the count below zero but not
that each one is paid. Issue's own simulator assertion
``RspCreditsFromReceived`` checks that.

.. list-table:: Adagrad engine rules (``make formal``)
   :header-rows: 1

   * - Rule
     - Unit
     - SVA name
   * - Every stepped update picks the poison bit of the last stepped update
       of its word or of the last fence that wrote it
     - state
     - ``AdaStatePoisonSeen``
   * - Every stepped update whose word is not poisoned picks the value that
       the last stepped update of its word wrote, or that the last fence
       wrote
     - state
     - ``AdaStateValueSeen``
   * - Issue spends a response credit, for a forwarded request or an own
       response, only while it holds one, and holds at most 255
     - issue
     - ``AdaRspCreditHeld``, ``AdaRspCreditsInRange``
   * - Every response credit granted downstream was received from upstream
       and not granted before
     - issue
     - ``AdaRspGrantReceived``
   * - The credits received and not granted cover those held and those spent
       on requests not yet granted
     - issue
     - ``AdaRspCreditsCovered``
   * - At most one grant downstream a cycle
     - issue
     - ``AdaRspGrantOneHot``

Both harnesses drive every input from a free value. The state checker also
states five rules of the environment, which the state harness assumes and the
simulator checks: one update a frame (``AdaStateAdmitSpacing``), no stepped
update seven cycles behind another, whose read would meet the other's write on
the port (``AdaStatePortSpacing``), no stepped update admitted from the cycle
after a write command's access cycle to the cycle after its ``done_o``, as
csr raises ``fence_o`` (``AdaStateFenceRespected``), one command at a time
(``AdaStateCmdWhenFree``), and a stepped update's word inside the store
(``AdaStateAddrInStore``).

.. list-table:: Assumptions of the Adagrad engine harnesses
   :header-rows: 1

   * - Harness
     - Assumption
   * - both
     - reset in the first cycle only
   * - state
     - updates of any kind but lookups, at any spacing of four cycles or more
       but seven, with the word inside the store for a stepped update and
       address zero for the others. Intake admits at multiples of four
       cycles, so the harness allows more
   * - state
     - G arrives in A + 34 of every stepped update with a free value
   * - state
     - commands one at a time, ``INIT`` inside the store, ``READ`` and
       ``WRITE`` of a word inside it, and no stepped update admitted under
       the fence of an ``INIT`` or ``WRITE`` as above
   * - credit
     - the tenant is below ``NumTenants``. Flight entries, payload beats,
       ``drained_i``, ``own_ready_i``, the row port's ready inputs and all
       credit inputs are free in every cycle

The state harness takes the unit at ``StateRows`` 4, the smallest size the
unit's parameter takes without a change of behaviour: the store is a power of
two, the slot ring, the pipeline and the forwarding do not depend on the
size, and 4 words of 39 bits stay in the RAM wrapper's flop model. The RAM is
the project's wrapper with its flop model, and the add lane is the real
``bzt_fp_add``. The wrapper has no fault input, so double-bit errors come
from the store's contents, which are free after reset: any word may read
clean, correctable or uncorrectable until it is first written. A fault that
arises after a word was written is not modelled in the proof. The credit
harness takes issue with two tenants and the default credit sizes.

The harness invariants relate the unit's age pipelines, slot ring, port
command, forwarding register, pick and rate registers and the RAM's words to
the checker's shadow and to its pipeline of admitted updates, which the
harness binds two cycles longer (``Ages``), and bound the command state. Each is an assertion proved in the same job.
For a word still unknown, the harness compares the read and the pick with the
store's own contents.

.. list-table:: Adagrad engine proofs (``make formal``)
   :header-rows: 1

   * - Job
     - Engine
     - What it shows
   * - ``ada_state:prove``
     - ``smtbmc bitwuzla``, k-induction of depth 4
     - ``AdaStatePoisonSeen`` and ``AdaStateValueSeen`` without a bound, at
       four state words
   * - ``ada_state:cover``
     - ``smtbmc yices``, depth 42
     - forwarding at each in-flight distance (4, 5 and 6 cycles), a poisoned
       read from the store, poison taken by forwarding, a known poisoned word
       picked again, a read of a known word from the store, a read after a
       fence, an ``INIT`` of two words or more, a ``WRITE``, a fence that
       waits for updates in flight, an indirect read and the full depth
   * - ``ada_credit:prove``
     - ``smtbmc bitwuzla``, k-induction of depth 2
     - the credit rules without a bound
   * - ``ada_credit:cover``
     - ``smtbmc bitwuzla``, depth 16
     - a request that spends the last credit, an own response, a grant
       downstream with no credit left, a tenant change with a grant owed, a
       full request slice and the full depth
   * - ``ada_state:check``, ``ada_credit:check``
     - ``abc bmc3``
     - the same rules as BMC from reset. Not in the default jobs, and not run

The indirect read is not checked against the shadow, and the saturation of
the credit count at 255 is proved safe but not shown reachable, because it
takes 255 grants. As a check that the state proof is not vacuous,
``ada_state:prove`` was run on a copy of the RTL in which a forwarded pick
drops the poison bit, the fault of design review finding A2. The base case
passed and the induction failed on the pick invariant, so the job failed.

The four jobs ran with ``make formal FORMAL_JOBS='ada_state:cover
ada_state:prove' FORMAL_PARALLEL=2`` and ``make formal
FORMAL_JOBS='ada_credit:prove ada_credit:cover' FORMAL_PARALLEL=1`` under
``taskset -c 2-7`` while layout runs held those cores. The figures are the CPU
seconds that SymbiYosys reports. ``ada_state:prove`` is the one new job over a
minute of CPU time. An earlier run of the same job, before the harness took its
pipeline of updates from the checker, took 127 CPU seconds, so its time varies
by about a fifth with the load. Most of it goes to the last induction step, and the trials
below did not shorten it.

.. list-table:: Adagrad engine run times (``make formal``)
   :header-rows: 1

   * - Job
     - Engine
     - Depth
     - Seconds
     - CPU seconds
   * - ``ada_state:prove``
     - ``smtbmc bitwuzla``
     - 4
     - 177
     - 151
   * - ``ada_state:cover``
     - ``smtbmc yices``
     - 42
     - 82
     - 63
   * - ``ada_credit:cover``
     - ``smtbmc bitwuzla``
     - 16
     - 19
     - 14
   * - ``ada_credit:prove``
     - ``smtbmc bitwuzla``
     - 2
     - 8
     - 6

.. list-table:: Adagrad engine trials
   :header-rows: 1

   * - Job
     - Engine or change
     - Result
     - CPU seconds
   * - ``ada_state:prove``
     - ``smtbmc bitwuzla``, depth 2
     - induction failed on the store invariant, not inductive at that depth
     - 39
   * - ``ada_state:prove``
     - ``smtbmc bitwuzla``, depth 3, add lane cut to a free output
     - pass
     - 98
   * - ``ada_state:prove``
     - ``smtbmc yices``, depth 4
     - stopped in induction step 1 after over two minutes, not decided
     - not counted
   * - ``ada_state:prove``
     - ``abc pdr``
     - stopped after about four minutes, not decided
     - not counted
   * - ``ada_state:cover``
     - ``smtbmc bitwuzla``, depth 48
     - stopped in step 43 after eight minutes of wall time, with every cover
       point but the full depth reached by step 40
     - not counted

The cut add lane is kept out of the job, because it saved a quarter at most
and the job then no longer proves the unit as built. With the checkers bound,
``make test TESTS='ada_state ada_state_macros ada_state_full ada_issue
ada_smoke ada_smoke_full' TEST_JOBS=2`` passed all 12 runs, and ``make mutants
MUTANT_UNITS=ada_state`` killed both deliberate test bugs of the unit. A
copy of the state checker with ``AdaStateValueSeen`` inverted failed every
``ada_state`` seed, which shows that the rules are bound and checked there.
Once the rules were bound in the engine's harness and the system test, the
19 runs of the harness, smoke and system tests given in section Engine tests
passed on commit e77a1ef, and ``ada_rows_layout`` passed under Verilator.

Limits
------

Data errors are injected through the backdoor into the flop model of the data
RAMs. A build with RAM macros is not reached, and no other RAM (tags, fill
buffers, write-back data) is corrupted. On the inference top the test runs
its lookup cases only. When a write fails on B and finds its tenant's poison
share full, the block logs two events. ``tb_data_errors`` expects the log to
hold ``WRITE`` with the overflow bit set and ``ERR_COUNT`` at exactly two, as
the Interface specification (section Errors) states, and it checks the table
poisoning by the responses.

Several review cases are passed through by sweeps with steps of two to eight
cycles, or reached by chance, rather than hit at an exact cycle: findings 17
and 18, and C1 and C2 of the implementation review. The sweep for C3 moves in
single cycles, counted from the host queue rather than from the slot. A pause
in response credits under an all-hit stream (C8) is not tested.

``tb_stress`` only accepts POISON for a table that can be poisoned whole and
checks the values of its rows. It checks ``HITS`` and ``MISSES`` only against
the bounds the Interface specification gives, and ``WB_BYTES`` only as a sum
over the tenants. ``tb_iso_hit_miss`` and ``tb_iso_admission`` check them
exactly on directed sequences. The set of a row is the set hash given in the Interface
specification (section Admission and replacement).

The isolation tests leave these out:

* No counter is taken to its wrap. The Interface specification (section
  Counters) lets software clear a counter but not preset it, so a wrap needs
  2\ :sup:`32` events. The soonest is ``WB_BYTES``, after 2\ :sup:`24`
  write-backs. At the flush rate of ``perf_writeback`` (one row every five
  cycles) that is about 84 million cycles, and the full-size tests simulate
  about 6,000 cycles a second, so it would take about four hours and is not
  run. ``STALLS`` needs 2\ :sup:`32` cycles and the other counters
  2\ :sup:`32` requests.
* In ``tb_iso_hit_miss`` the lookup of a row evicted into the write-back
  buffer while AW is held off, whose W beats have already left ahead of AW,
  is held until the row's B and then read again from HBM (seeds 1 and 2,
  both sizes). The Interface specification (section Where requests meet)
  holds a request to a row whose write awaits B, so the test accepts this and
  only reports it. A lookup answered from the buffer before its write has
  started is not reached.
* The write-back entries a tenant holds cannot be seen at the ports. They are
  bounded from the reads the tenant makes while AW is held off, and the two
  entries that may drain their W beats ahead of AW leave that bound loose by
  two.
* ``ADMITS`` and ``REJECTS`` are predicted only for a tenant whose mask holds
  one way, so that the victim needs no RRIP prediction, and only for misses
  read from HBM, not from the write-back buffer.
* Aging is checked with the window written before the tenant's first lookup,
  over two windows, and not with a sweep still running at the next window.
  The predictor halves a region at once, so it does not model a halving
  that waits for the tenant's previous sweep, nor the miss compared
  unhalved in that case.
* ``STALLS`` is checked exactly only for a held payload and for heads that are
  always eligible, not for response-row or MSHR caps.
* The latency limits hold the memory time out, so the memory's own ordering
  of R beats is not judged. The ``axi_r_*`` runs measure the bound against
  pauses, bursts set aside and deferred bursts (section Read data pauses and
  interleaving), not against a memory that holds every burst open.
* The isolation bound is checked only where the specification states it. No
  latency is bounded while another tenant has an operation in the data array
  banks, for example its hits, or while the quiet tenant sends updates. No
  latency is measured during a maintenance walk, at other tenants' weights
  above 1, or while another tenant has both reads and writes waiting, so the
  walk term is not exercised. The AR term with writes waiting is checked in
  picks, not in latency, by the ``axim`` unit test (four tenants at 4:2:1:1,
  writes waiting for tenants 0 and 3).
* The quiet tenant's MSHR minimum is checked from its reads outstanding. The
  MSHR that a hit reserves in case it misses is not seen at the ports.

Three MSHR rules and the retirement bounds are proved only to a bounded depth
(section Formal checks), and the other rules without a bound. The retirement
bounds are checked only at L = 6 and K = 0, and only for the first MSHR (allocated
in cycle 5) and the first write-back entry (allocated in cycle 4), because a
later allocation plus the bound lies beyond the depth. The MSHR bound
includes failed fills, poisoned forwards and failed writes. The write-back
bound does not include poisoned copy-in beats, B errors or the poison store,
so the hold of an entry whose write fails is not bounded by a proof.

The pooling engine's rules are proved at four slots and four gradient rows
only, and the larger rings of the layout and full sizes are not proved. The
proofs compare two bits of each data beat, and cover a tenant change only
while issue holds no slot. The rules do not check ``rsp_err_o``, the error
events of the response checks.

The Adagrad engine's state rules are proved at four state words only, and
the larger stores of the layout and full sizes are not proved. Double-bit
errors come only from the store's contents after reset, so a fault that
arises in a word after it was written is not modelled. The indirect read is
not checked against the checker's shadow. The credit proof shows that an own
response never takes issue's count below zero, but not that each one is
paid, which only the simulator assertion ``RspCreditsFromReceived`` checks.
The saturation of the credit count at 255 is proved safe, but no cover trace
shows it reached, because it takes 255 grants. The ``check`` tasks of
``formal/ada_state.sby`` and ``formal/ada_credit.sby`` (BMC from reset) are
not in ``FORMAL_JOBS`` and have not been run (section Adagrad engine rules).
