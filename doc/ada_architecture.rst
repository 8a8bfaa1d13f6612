Adagrad engine microarchitecture
================================

The Adagrad engine is built from eight units around one fixed-latency
pipeline. Intake takes requests and gradient rows from the host, keeps the
rows in a gradient buffer, and admits requests in acceptance order into the
flight queue of issue. An update of a table with Adagrad is read from the
buffer into norm, which sums the squares of its elements into G. State adds G
to the row's state word m and writes it back, the rate unit turns the new m
into the factor k, and scale reads the row a second time and multiplies it by
-k. Issue sends requests and payloads downstream in admission order and
starts the responses that the engine makes itself, which rsp merges into the
stream of responses coming back from the row server. Csr holds the
registers. Every unit runs on ``clk_i`` and resets on ``rst_ni``. The package
``bzt_ada_pkg`` holds the sizes, latencies, structs and enums named below,
``bzt_fp_pkg`` the FP32 and BF16 types, and the cache's ``bzt_pkg`` the host
protocol types (``req_t``, ``status_e``, ``format_e``, ``rsp_user_t``). What
is seen at the ports is fixed by the Adagrad engine interface specification,
and this page does not repeat it.

::

  host request, host payload
       |
       v
     intake (intake queue, tenant checks, gradient buffer, admission) ---+
       |            |                                  ^                 |
       | row beats  | admitted updates     second read |          flight |
       v            v                                  |         entries |
     norm --G--> state --m, lr, eps--> rate --k--> scale                 |
     (squares,   (state RAM, SECDED,   (sqrt,      (scalar queue,        |
      tree)       step, forwarding)     + eps,      -k x g)              |
                                        divide)      |                   |
                                                     | beats, own entries|
                                                     v                   |
                                                   issue <---------------+
                                                   (flight queue, payload
                                                    queue, credits)
                                                     |  |  own responses
        row request, row payload, row rsp credits <--+  |  to rsp
                                                        v
  row response ---------------------------------------> rsp --> host response
  APB --> csr (registers, settings, state commands, counters, error log)

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``bzt_ada_csr``
     - APB4 registers, table settings and their region check, tenant write
       check, state command decode and fence, counters, error log, interrupt
   * - ``bzt_ada_intake``
     - host request and payload input registers, tenant checks, intake queue,
       gradient buffer in four beat banks, pairing of updates with payload
       rows, upstream request and payload credits, frame counter, admission
       into the flight queue, norm's reads
   * - ``bzt_ada_norm``
     - 32 square lanes, the pairwise adder tree and the scaling to G
   * - ``bzt_ada_state``
     - state RAM with SECDED, the state step with its forwarding, the state
       walker and the indirect read and write
   * - ``bzt_ada_rate``
     - square root, add of eps and divide, each correctly rounded, one input
       a cycle at a fixed latency
   * - ``bzt_ada_scale``
     - scalar queue, second read of the row, 32 multiply lanes for -k x g, 32
       BF16 rounding lanes, pass-through of raw rows, own-response markers
   * - ``bzt_ada_issue``
     - flight queue, downstream request and payload ports and credits,
       payload queue, upstream response credits, own responses
   * - ``bzt_ada_rsp``
     - downstream response input, insertion of own responses, upstream
       response output, count of responses owed, error responses of stepped
       updates

The core ``bzt_ada_core`` connects the eight units, and the top
``bzt_ada_top`` instantiates the core and sets its parameters. The shared
leaves are used as below.

.. list-table::
   :header-rows: 1

   * - Leaf
     - Used by
     - Ports and timing
   * - ``bzt_fp_mul``
     - norm (32 squares, one G scale), scale (32)
     - ``valid_i``, ``a_i``, ``b_i`` (``fp32_t``), ``valid_o``, ``product_o``.
       Registered product ``AdaMulLatency`` (4) cycles after the operands.
       Only the valid pipeline is reset
   * - ``bzt_fp_add``
     - norm (33), state (1)
     - ``load_i[1:0]``, ``a_i``, ``b_i``, ``sum_o``, FP32 (``ManW`` 23,
       ``NarrowRound`` clear, ``narrow_i`` low). ``load_i`` enables its two
       register stages and ``sum_o`` is combinational from the second, so a
       sum taken into a register is there ``AdaAddLatency`` (3) cycles after
       the operands
   * - ``bzt_fp_narrow``
     - scale (32)
     - ``value_i`` (``fp32_t``), ``value_o`` (``bf16_t``), combinational
   * - ``bzt_queued_bank``
     - intake (four beat banks)
     - single-port bank whose reads win, with a write queue of
       ``AdaBankQueueDepth`` entries written in the bank's free cycles
   * - ``bzt_secded_enc``, ``bzt_secded_dec``
     - state
     - ``DataBits`` data bits, 64 by default (the data array's (72,64)
       code), with the check bits and the Hsiao columns derived from it. State
       uses 32 data bits, which take 7 check bits
   * - ``bzt_ram_sp``
     - state (state store), intake through ``bzt_queued_bank``
     - one access a cycle, read data in the cycle after the request

Sizes
-----

The build parameters are those of the interface specification (section
Parameters). The fixed sizes come from the package.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - ``AdaIntakeDepth``
     - 16
     - requests in the intake queue, the upstream request credits
   * - ``AdaPendingRows``
     - 8
     - gradient rows not yet admitted, the upstream payload credits
   * - ``AdaAdmittedRows``
     - 40
     - pipeline places: admitted updates whose row scale has not yet read
       whole
   * - ``AdaBufferRows``
     - 48
     - rows of the gradient buffer, the two above together
   * - ``AdaFlightDepth``
     - 64
     - admitted requests not yet sent downstream or answered by the engine
   * - ``AdaScalarDepth``
     - 40
     - k values waiting for scale, one for each place
   * - ``AdaPayQueueBeats``
     - 16
     - payload queue places, counted as credits in scale. A beat holds its
       place until it leaves the row payload port, and every beat can be
       waiting for its request while the port's slice is empty, so issue
       keeps all 16 in flops ahead of the slice
   * - ``AdaBankQueueDepth``
     - 1
     - writes waiting per beat bank. A bank takes at most one payload write a
       frame and is never busy two cycles running, so a queued write leaves in
       the next cycle
   * - ``RateLatency``
     - 33
     - rate unit, ``valid_i`` to ``valid_o``: square root 14, add of eps 3,
       divide 16, each with two result bits a stage

Ids in the structs are sized for the full build. A smaller build leaves their
upper bits at zero.

The frame
---------

Intake runs a free-running frame counter of ``FrameCycles`` (4) cycles,
cleared by reset, and shows the phase on ``phase_o``. Updates are admitted
only in phase 0, so at most one a frame, which is also the rate of the
payload ports. Lookups are admitted in any phase, one request a cycle at
most. Because an update's every later step has a fixed offset from its
admission cycle A, every access to a beat bank and to the state port falls
in a fixed phase, and no arbiter is needed between norm, scale, state and
the indirect accesses.

.. list-table:: Port use by phase, A in phase 0
   :header-rows: 1

   * - Port
     - Phase 0
     - Phase 1
     - Phase 2
     - Phase 3
   * - beat bank 0
     - free
     - norm read
     - free
     - scale read
   * - beat bank 1
     - scale read
     - free
     - norm read
     - free
   * - beat bank 2
     - free
     - scale read
     - free
     - norm read
   * - beat bank 3
     - norm read
     - free
     - scale read
     - free
   * - state port
     - free
     - free
     - update write (A + 38)
     - update read (A + 31)

Payload writes into a bank wait in the bank's queue for a free phase. The
busy phases of a bank are never adjacent, so a write waits one cycle at most.
Indirect reads use the free phases of the state port, which state finds as
the cycles that no update access takes. The walk and the indirect write run
alone on the port, during a fence.

Pipeline
--------

Cycles are counted from the admission cycle A of an update. The figures are
the designed depths, and the tests measure the
results at the ports.

.. list-table:: Pipeline depth
   :header-rows: 1

   * - Step
     - Cycles
     - Ends in
   * - admission to the read of beat 0 from bank 0
     - 1
     - A + 1
   * - bank read to norm's multiply lanes
     - 1
     - A + 2
   * - squares (``bzt_fp_mul``)
     - 4
     - A + 6
   * - tree inside a beat, 5 levels of ``bzt_fp_add``
     - 15
     - A + 21
   * - wait for beat 3's partial sum
     - 3
     - A + 24
   * - tree across beats, 2 levels
     - 6
     - A + 30
   * - scale to G (``bzt_fp_mul`` by 2\ :sup:`-6` or 2\ :sup:`-7`)
     - 4
     - A + 34
   * - state add, new m registered for rate
     - 3
     - A + 37
   * - rate unit
     - 33
     - A + 70
   * - k taken from the scalar queue, first read in phase 3
     - 1
     - A + 71
   * - reads of beats 0 to 3, row released
     - 4
     - A + 75
   * - H, admission to the row's reuse
     - 76
     -
   * - multiply and rounding of beat 0 (``AdaScaleLatency`` after its read)
     - 6
     - A + 77
   * - payload queue to the row request port
     - 2
     - A + 79

At one update a frame, H cycles need H/4 places. 76 cycles need 19 of the
40, so a short wait of scale for payload room does not slow admission. The
rate target holds up to H of about 168. A design whose H passes
``HoldCyclesRework`` (150) cycles is reworked. The upstream payload's last
beat L reaches the bank by L + 2, its row is complete from L + 3, and the
update is admitted by L + 6, so its request reaches the row port by L + 85
against the limit of 128.

An update of a table without Adagrad (``ADA_KIND_RAW``) or with its row
outside the table's state region (``ADA_KIND_RANGE``) reads nothing into
norm and makes no state access. It still takes a place, a buffer row and an
entry in every stage, and reaches rate and scale at the same offsets as a
stepped update, so every update leaves scale in admission order. Scale
passes a raw row through unchanged and releases a range row without reading
it.

Gradient buffer
---------------

Intake holds ``AdaBufferRows`` rows in four beat banks, bank k holding beat k
of every row, each bank a ``bzt_queued_bank`` of 64 x 512 bits of which the
ring uses 48. The bank is sized to every value of the 6-bit row index, so that
no read can pass its end, and the macro build maps it to the same 64-row
macros as a 48-row bank. The rows form
one ring with three pointers: the row written by the payload port, the next
row to be admitted and the oldest admitted row. The ring starts at row 0
after reset, so the n-th row kept since reset is row n mod 48. An update is
paired with the next row to be admitted, so the n-th update pairs with the
n-th payload row.

Each payload beat is checked in its input register, in the cycle after its
handshake. A beat of another tenant is dropped. The first beat of a row is
dropped, and the rest of its row with it, when ``AdaPendingRows`` rows are
held in that cycle. A row is held from the cycle after its first beat is
checked until its update is admitted, and an admission in the checking cycle
does not count. Beat k of a kept row is written to bank k at once, or one
cycle later through the bank's queue when the bank is read in that cycle. A
row is complete in the cycle after the write of its beat 3 is made. Its beats
0 to 2 are written no later, because each bank takes at most one payload
write a frame.

Places are counted in intake. Admission of any update takes one, and
``release_i`` from scale returns one and frees the oldest admitted row, in
admission order. Scale releases a row in the cycle after its last read, and
the row of an update that the engine answers in the cycle where that read
would have ended, so at most one row is released a frame.

Admission
---------

A request is checked in its input register, in the cycle after it is
presented. It is refused with ``REQ_TENANT`` when its tenant is not
``tenant_i``, and otherwise with ``NO_CREDIT`` when the intake queue holds
``AdaIntakeDepth`` requests in that cycle. The input register is out of
reset at the end of the first cycle after reset, so a request presented in
that cycle is checked like any other, and ``host_req_ready_o`` is ``rst_ni``
itself. An admission in the same cycle
does not make room for it, because a host within its credits never needs it.
The queue is a head register and a ring of ``AdaIntakeDepth`` - 1 entries
behind it. The head's table is also held one-hot, so that the table's
settings are selected in cycle A without a decode.

Intake decides the admission of the head of the intake queue in cycle A from
registered state. The head is admitted when all of these hold:

.. list-table::
   :header-rows: 1

   * - Condition
     - For
     - Counted in ``STALLS``
   * - ``enable_i`` is set
     - every request
     - no
   * - the flight queue has a free entry
     - every request
     - yes
   * - the phase is 0
     - updates
     - no
   * - the paired row is complete
     - updates
     - yes
   * - a place is free
     - updates
     - yes
   * - ``fence_i`` is low
     - updates of a table with its Adagrad bit set
     - yes

At admission intake reads the table's settings, ``lr_i`` and ``eps_i`` and
decides the kind: ``ADA_KIND_LOOKUP``, ``ADA_KIND_RAW`` for a table without
Adagrad, ``ADA_KIND_RANGE`` for a row at or above ``state_rows``, and
``ADA_KIND_STEP`` with word address ``state_base + row`` otherwise. It pulses
the upstream request credit, and for an update the payload credit, in A + 1.
A range update raises ``STATE_RANGE`` on ``admit_err_o`` in A + 1. The
fields of ``flight_o``, ``admit_o`` and ``admit_err_o`` are loaded in every
cycle and are meaningful only while their valid bit is set. ``admit_o.addr``
is zero for kinds other than ``ADA_KIND_STEP``.

State step
----------

State receives every admitted update on ``admit_i`` in A + 1 and keeps it
until its step. For a stepped update, with T = A + 34 the cycle of its G:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - T - 4
     - the read is registered as the port command, and the update is marked
       to forward or not by the rule below
   * - T - 3
     - read the word at the update's address
   * - T - 2
     - the word is registered as it leaves the RAM, because the read data
       crosses every macro of the store
   * - T - 1
     - decode the word (``bzt_secded_dec``) and pick m into a register with
       the poison bit and the corrected flag: the forwarded value if the
       update is marked, otherwise the decoded word
   * - T
     - the add lane takes m from the register and G from ``g_i``
   * - T + 2
     - the sum is registered as the new m in the rate register, with the
       poison bit
   * - T + 3
     - ``rate_o`` carries the new m. The check bits are encoded into the
       port command
   * - T + 4
     - the word is written, unless the update is poisoned

An update forwards when the last stepped update before it has the same word
and writes that word at or after the later update's read. State decides
this from the order of the accesses, not from the phase. Counted from the
earlier update's T, an update admitted one frame later reads in T + 1,
before the write in T + 4, so at its pick in T + 3 it takes the new m from
the rate register, which holds it from T + 3 until the next sum. An update
admitted two frames later, eight cycles apart, reads in T + 5, after the
write, and takes the word from the RAM. No other update can be in flight on
the word, so one forwarding register is enough. The loop from the rate
register through the pick and the add back to the rate register takes
exactly one frame, and the add lane starts from a register. The unit works
the same at any spacing of four cycles or more but seven, at which a read
would meet the write of the update before it on the port, so the unit
testbench also drives spacings that intake cannot make.

Poison travels with the value. An update is poisoned when the decoded word it
picks is uncorrectable or when it picks a forwarded value that is poisoned.
A poisoned update writes nothing, passes status POISON in its side band to
rate, and raises ``STATE_POISON`` on ``err_o`` in T + 3. A correctable word
that is picked is used corrected, written back by the update's own write,
and counted on ``ctr_corrected_o`` in T + 3. A word overridden by forwarding
is not counted, because the earlier update that read it was.

Updates of other kinds pass state without an access and leave on ``rate_o``
in A + 37 like stepped ones, a range update with status DECERR.

Fences, walker and indirect access
----------------------------------

Csr raises ``fence_o`` from the access cycle F of a state command that writes
(``STATE_OP_INIT`` or ``STATE_OP_WRITE``) and passes the command on ``cmd_o``
in the same cycle. Intake admits no update of an Adagrad table from F on. The
last update that can have been admitted, in F - 1, writes its word in F + 37.
State waits from the cycle after ``cmd_i`` until no stepped update is left
that has still to write its word, which takes at most ``FenceDrainCycles``
(38) cycles and one cycle when no stepped update is in flight, and then owns
the port: the walker writes the encoded initial value to ``count`` words from
``addr``, one a cycle, or the single word is written. State pulses ``done_o``
in the cycle of the last write (in the cycle after the wait for an ``INIT`` of
no words), at most ``FenceDrainCycles`` + n cycles after ``cmd_i`` for n
words, and csr drops ``fence_o`` in the next cycle. Since nothing is admitted
during the wait and the walk, the first update after the fence finds no
forwarding candidate and reads the new word. Updates of other kinds may pass
state during the fence, because they make no access.

A read command (``STATE_OP_READ``) raises no fence. State reads the word in
the first free port cycle after ``cmd_i``, registers and decodes it like an
update's word, and returns the value and the flags on ``done_o`` three cycles
after the read, at most seven cycles after ``cmd_i``. It neither corrects the
word in the RAM nor counts it.

Scale and the scalar queue
--------------------------

Rate delivers k and the side band of every update in A + 37 + ``RateLatency``
(A + 70, a cycle of phase 2) into scale's scalar queue of ``AdaScalarDepth``
entries. Scale takes the oldest entry in a cycle of phase 2, when it holds
the places it needs in the payload queue: four for a forwarded update
(``ADA_KIND_STEP`` or ``ADA_KIND_RAW`` with status OKAY) and one for an
update that the engine answers (status POISON or DECERR). When the queue is
empty, the entry arriving from rate is taken in its own cycle, so an update
that finds room is taken in A + 70. An entry that has to wait stays in the
queue, and scale takes at most one entry a frame. The queue cannot overflow,
because each entry holds a place.

A forwarded row is read beat by beat in the four cycles after the take, in
phases 3, 0, 1 and 2 (``grad_rd_o``). Each beat enters the 32 ``bzt_fp_mul``
lanes with -k in the cycle after its read, and then the 32 ``bzt_fp_narrow``
lanes and the output register, so the scaled beat reaches ``pay_o``
``AdaScaleLatency`` (6) cycles after its read. Lane i takes element i of the
beat, bits 32i+31:32i from FP32 (lanes 0 to 15) or bits 16i+15:16i widened
from BF16 (lanes 0 to 31). The lanes form eight groups of four. Each group
loads its own copy of the operand and the row's format from the row
register, and the copies carry the ``keep`` attribute, so that synthesis
does not merge them into one register that drives all 32 lanes.

A raw row takes the same path and leaves unchanged, bit for bit, NaN payloads
included. Its operand is 1.0, and each lane multiplies a carrier in [1, 2)
with sign 0, biased exponent 127 and the raw bits in its fraction, which the
multiply returns exactly. A BF16 element fills the upper 16 fraction bits of
its own lane. An FP32 word puts its low 23 bits in lane i and its upper 9
bits in lane i + 16, and the output register joins the two. A raw row
therefore needs no delay line beside the lanes.

An answered update gives one entry with ``own`` set in the cycle its beat 0
would have had, so entries leave scale in admission order. The data of an
own entry is not defined. Scale pulses ``release_o`` five cycles after every
take, which is the cycle after the read of beat 3 of a forwarded row. Because
takes come at most one a frame, so do releases.

Issue and responses
-------------------

Issue writes ``flight_i`` into its flight queue, a head register with a ring
of ``AdaFlightDepth`` - 1 entries behind it, and works on the head. An entry
reaches the head in the cycle after ``flight_i`` when the ring is empty. The
payload queue holds the entries of ``pay_i`` in the order of their updates:
four beats for a forwarded update, one own entry for an answered one. A
claim pointer marks the first entry of the oldest payload that no decision
has taken yet, and that entry belongs to the head when the head is an
update.

A lookup is sent when issue holds a downstream request credit and an
upstream response credit and the request slice has room. An update is sent
when, in addition, the entry at the claim pointer is its beat 0 and issue
holds a payload credit. Sending a request spends the request credit, the
payload credit for an update and the upstream response credit, moves the
claim pointer past the payload and pulses ``row_rsp_credit_o`` in the cycle
after the request's handshake. That handshake is registered, and beat 0
enters the payload slice in the next cycle, so it leaves the port no earlier
than two cycles after the request's handshake. The beats of one payload
follow in order, one a cycle while the slice has room.

Issue keeps an 8-bit upstream response credit count for every tenant, each
counting the registered pulses of its own bit of ``host_rsp_credit_i`` and
saturating at ``AdaRspCreditMax``. A send or an own response spends from the
count of ``tenant_i`` only. Beside each count sits a registered flag that
the count is not zero, formed from the old count, the grant and the spend
rather than from the new count, and the send decision reads only the flag
of ``tenant_i`` through a one-bit select.

When the entry at the claim pointer is an own entry, issue waits until it is
at the head of the payload queue and the payload slice is empty, and for
``drained_i``, ``own_ready_i`` and an upstream response credit. It then
spends the credit, passes the response on ``own_o`` and pops both entries.
The empty slice keeps the place freed by the own entry away from a cycle in
which a beat leaves the port, so ``pay_free_o`` frees one place at a time.
Issue decides no own response in the cycle after one, and rsp's register
holds the first for at least the cycle after that, so two own responses are
at least three cycles apart. The flight entries behind the answered update
wait, so its response leaves upstream after every response to an earlier
request and before any response to a later one.

Rsp takes row response beats into its input slice from the second cycle
after reset. It drops beats of other tenants and counts the responses owed:
one more for each ``fwd_i``, one less at the last beat of each response
passed. A request whose ``fwd_i`` is valid counts as owed in that cycle,
because it is already on the row request port. The count holds up to 255,
which a host that keeps at most 255 response credits outstanding never
exceeds.

Whether a response of the engine's tenant is passed or dropped is decided
at its first beat. When nothing is owed and ``fwd_i`` is not valid, the
response is a stray. A stray flag then drops its beats without waiting for
room in the output slice, up to its last, where it raises ``RSP_STRAY`` and
leaves the owed count as it is. Every other response passes to the output
slice beat by beat and settles at its last beat.

Rsp keeps a bit per tag, set by a stepped ``fwd_i`` and cleared by any other
``fwd_i`` of that tag. At the last beat of a response passed with status
POISON, DECERR or 3, it raises ``ROW_POISON`` or ``ROW_DECERR`` and counts it
on ``ctr_row_error_o`` when the response belongs to a stepped update. That is
the bit of its tag, except that a ``fwd_i`` valid in the same cycle decides
instead when it has the same tag or when nothing else is owed, because the
response then settles that request. The opcode in TUSER is not checked,
because the tag alone names the request. These events are raised in the
cycle after the last beat leaves the input slice, which host backpressure
can delay.

An own response waits in a one-entry register and enters the output slice
between two responses, ahead of any beat waiting in the input slice. Issue
sends it only once every forwarded request has had its response, so such a
beat belongs to a later request or is a stray. A stray dropped meanwhile
does not hold it back.

Unit interfaces
---------------

Every link below is a registered output of its producer unless it says
otherwise. A struct with a ``valid`` field is a one-cycle event, and the
consumer must take it in that cycle. Links with a ready signal say so. Cycle
A is the admission cycle of the update concerned.

.. list-table:: Port registers
   :header-rows: 1

   * - Unit
     - Ports
   * - intake
     - host request input register and ``host_req_ready_o``, host payload
       input register and ``host_pay_tready_o``, ``host_req_credit_o``,
       ``host_pay_credit_o``
   * - issue
     - row request register slice, row payload register slice, input
       registers of ``row_req_credit_i``, ``row_pay_credit_i`` and
       ``host_rsp_credit_i``, ``row_rsp_credit_o``
   * - rsp
     - row response input register slice, whose ready is
       ``row_rsp_tready_o``, and host response output register slice
   * - csr
     - APB and ``irq_o``

Each register slice is the cache's two-entry ``bzt_reg_slice``. Every port
therefore starts or ends at a register, as in the cache, and the port ready
inputs drive only the slices, credit flops and counter event flops.

Csr
~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``enable_o``
     - to intake: ``logic``
     - ``CTRL.enable``
   * - ``tenant_o``
     - to intake, issue, rsp: ``tenant_t``
     - ``TENANT``
   * - ``table_cfg_o``
     - to intake: ``ada_table_cfg_t [NumTables-1:0]``
     - every table's Adagrad bit, format, state base and state row count
   * - ``lr_o``, ``eps_o``
     - to intake: ``fp32_t``
     - ``LR``, ``EPS``
   * - ``fence_o``
     - to intake: ``logic``
     - from the access cycle of a writing state command through the cycle
       of ``done_i``, low from the next cycle
   * - ``cmd_o``
     - to state: ``ada_state_cmd_t``, in the access cycle
     - the state command. For ``STATE_OP_INIT`` csr resolves the table's
       region into ``addr`` and ``count`` and puts ``STATE_INIT`` in
       ``data``. ``READ`` and ``WRITE`` carry ``STATE_ADDR`` with a count of
       one, and ``STATE_WDATA`` in ``data``
   * - ``done_i``
     - from state: ``ada_state_done_t``
     - the command has ended. Csr clears ``STATE_STATUS.busy``, stores the
       data and flags if the command was a ``READ``, and sets
       ``IRQ_STATUS[1]``
   * - ``intake_idle_i``, ``rsp_idle_i``
     - from intake and rsp: ``logic``
     - ``STATUS.idle`` is set when both are and issue's idle bit is
   * - ``issue_status_i``
     - from issue: ``ada_issue_status_t``
     - issue's idle bit and the credits held, as at the start of the cycle
   * - ``req_err_i``, ``pay_err_i``, ``admit_err_i``, ``state_err_i``,
       ``rsp_err_i``, ``issue_err_i``
     - from intake, state, rsp and issue: ``ada_err_evt_t``
     - error events, at most one on each link a cycle, in that order of
       priority, with ``TENANT`` between ``rsp_err_i`` and ``issue_err_i``
   * - ``ctr_lookup_i``, ``ctr_update_i``, ``ctr_raw_i``, ``ctr_own_i``
     - from issue: ``logic``
     - one request sent or own response started
   * - ``ctr_row_error_i``
     - from rsp: ``logic``
     - one error response to a stepped update
   * - ``ctr_stall_i``
     - from intake: ``logic``
     - one stall cycle
   * - ``ctr_corrected_i``
     - from state: ``logic``
     - one corrected word used

Csr takes each transfer into registers in its setup cycle through the
shared APB port (``bzt_apb_port``), and answers it in its wait cycle. Read data, ``PSLVERR``, the tenant check, the region check and the
state command check come from the state in that cycle, and a write takes
effect at its end. The table registers are decoded from address bits 11:10
and 3:0, with bits 9:4 as the table, so each check reads one table's
settings through a 64-to-1 select. Csr keeps the op of the busy command, so
that an ``INIT`` or ``WRITE`` leaves ``STATE_RDATA`` and its flags as the
last ``READ`` set them. Csr zeroes the fields that an event's code does not
name before it logs the event. Each of the seven sources can raise one event
a cycle, and all of them are counted in ``ERR_COUNT`` in that cycle.

Intake
~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``flight_o``
     - to issue: ``ada_flight_t``, A + 1
     - every admitted request, in admission order
   * - ``flight_pop_i``
     - from issue: ``logic``
     - one flight entry freed. Intake counts free entries from
       ``AdaFlightDepth`` and may use a freed one from the next cycle
   * - ``admit_o``
     - to state: ``ada_admit_t``, A + 1
     - every admitted update
   * - ``norm_beat_o``
     - to norm: ``ada_norm_beat_t``, A + 2 + b
     - beat b of a stepped update, b = 0 to 3 in consecutive cycles
   * - ``norm_data_o``
     - to norm: ``data_t``, straight from bank b's RAM, with ``norm_beat_o``
     - the beat's data
   * - ``phase_o``
     - to scale: ``frame_phase_t``
     - the phase of the current cycle
   * - ``grad_rd_i``
     - from scale: ``ada_grad_rd_t``
     - read beat ``beat`` of row ``buf_row``, only in a cycle of phase 3 + beat
   * - ``grad_data_o``
     - to scale: ``data_t``, straight from the bank RAM, the cycle after
       ``grad_rd_i``
     - the beat
   * - ``release_i``
     - from scale: ``logic``
     - frees the oldest admitted row and its place
   * - ``req_err_o``, ``pay_err_o``, ``admit_err_o``
     - to csr: ``ada_err_evt_t``
     - ``NO_CREDIT`` or ``REQ_TENANT``, ``NO_PAY_CREDIT`` or ``PAY_TENANT``,
       ``STATE_RANGE``
   * - ``ctr_stall_o``, ``intake_idle_o``
     - to csr: ``logic``
     - stall cycle. Idle when both input registers and the intake queue are
       empty, the payload beat count is at a row boundary, and no row or
       place is held
   * - ``enable_i``, ``tenant_i``, ``table_cfg_i``, ``lr_i``, ``eps_i``,
       ``fence_i``
     - from csr
     - as above

Norm
~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``norm_beat_i``, ``norm_data_i``
     - from intake, A + 2 + b
     - the four beats of a stepped update, taken every cycle
   * - ``g_o``
     - to state: ``ada_g_t``, A + ``AdmitToG`` (34)
     - G of the update

Lane i squares element i of the beat, widened as in scale. In an FP32 beat
lanes 16 to 31 are not started, and a ``bzt_fp_mul`` lane that is not
started gives -0.0. Adding -0.0 leaves every value unchanged, so the FP32 sum
equals the six-level pairwise sum over 64 elements. The beat tree has
16, 8, 4, 2 and 1 add lanes in its five levels and gives beat b's partial sum
in A + 21 + b. One add lane forms s0 + s1 and s2 + s3 in A + 22 and A + 24,
and one more adds the two in A + 27. A ``bzt_fp_mul`` lane multiplies the sum
by ``GScaleFp32`` or ``GScaleBf16``. Norm has no stall and no reset beyond
its valid pipeline.

State
~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``admit_i``
     - from intake: ``ada_admit_t``, A + 1
     - every admitted update, at most one a frame
   * - ``g_i``
     - from norm: ``ada_g_t``, A + 34
     - G of each stepped update, in admission order
   * - ``rate_o``
     - to rate: ``ada_rate_in_t``, A + ``AdmitToRate`` (37)
     - new m, lr, eps and the side band of every update
   * - ``cmd_i``
     - from csr: ``ada_state_cmd_t``
     - state command
   * - ``done_o``
     - to csr: ``ada_state_done_t``
     - the command has ended
   * - ``err_o``
     - to csr: ``ada_err_evt_t``, T + 3
     - ``STATE_POISON`` with tag, table and row
   * - ``ctr_corrected_o``
     - to csr: ``logic``
     - a corrected word was used

State takes ``StateRows`` as a parameter. It holds every admitted update from
A + 1 until its sum in A + 36 in a ring of nine entries, one a frame, and the
address of the last one until its write. It asserts that each G arrives at
A + 34 of the oldest stepped update. ``rate_o`` carries m as +0.0 for an
update that is not stepped, so that the rate unit never sees an unknown
operand, and ``done_o`` carries zero data and flags for ``INIT`` and
``WRITE``.

Rate
~~~~

The ports are fixed by the rate unit. The core connects ``rate_o`` of state
to ``valid_i``, ``m_i``, ``lr_i``, ``eps_i`` and ``side_i`` (``ada_side_t``,
``SideW`` = ``AdaSideW``), and ``valid_o``, ``k_o`` and ``side_o`` to scale's
``rate_i`` (``ada_rate_out_t``). The unit takes one input a cycle, never
stalls, has a fixed latency of ``RateLatency`` cycles and resets only its
valid bits.

Scale
~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``rate_i``
     - from rate: ``ada_rate_out_t``, A + 37 + ``RateLatency``
     - k and the side band of every update, into the scalar queue
   * - ``phase_i``
     - from intake: ``frame_phase_t``
     - the phase of the current cycle
   * - ``grad_rd_o``, ``grad_data_i``
     - to and from intake
     - as above
   * - ``release_o``
     - to intake: ``logic``
     - one row and place freed, five cycles after the take
   * - ``pay_o``
     - to issue: ``ada_pay_t``, ``AdaScaleLatency`` after the read
     - payload beats and own entries, in admission order. An own entry's
       data is not defined
   * - ``pay_free_i``
     - from issue: ``logic``
     - one payload queue place freed. Scale counts places from
       ``AdaPayQueueBeats`` and may use a freed one from the next cycle

Issue
~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``flight_i``, ``flight_pop_o``
     - from and to intake
     - as above. Issue pops an entry in the cycle after it decides to send
       the request or pass the own response
   * - ``pay_i``, ``pay_free_o``
     - from and to scale
     - as above. A place is freed in the cycle after its beat leaves on the
       port or its own entry is popped
   * - ``fwd_o``
     - to rsp: ``ada_fwd_t``, the cycle after the decision to send
     - one request forwarded, with its tag and whether it is stepped
   * - ``own_o``
     - to rsp: ``ada_own_rsp_t``, the cycle after the decision
     - an own response. Decided only while ``own_ready_i`` is high and
       ``own_o`` is not valid, so rsp's register is still empty when it
       arrives
   * - ``own_ready_i``, ``drained_i``
     - from rsp: ``logic``
     - rsp can take an own response, and no forwarded request is owed a
       response
   * - ``tenant_i``
     - from csr: ``tenant_t``
     - tenant of the downstream ports and of the credit bits, and the
       tenant whose upstream response credits are spent
   * - ``issue_status_o``
     - to csr: ``ada_issue_status_t``
     - idle when the flight queue, the payload queue and both port slices
       are empty, no own response is on ``own_o`` and every downstream
       credit is back
   * - ``ctr_lookup_o``, ``ctr_update_o``, ``ctr_raw_o``, ``ctr_own_o``
     - to csr: ``logic``
     - lookup, stepped update or raw update accepted on the row request
       port, own response passed to rsp
   * - ``err_o``
     - to csr: ``ada_err_evt_t``
     - ``CREDIT_SURPLUS`` in the cycle after a request or payload credit
       return that found its count at the start value

Rsp
~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``fwd_i``
     - from issue: ``ada_fwd_t``
     - one more response owed, and the tag's stepped bit
   * - ``own_i``
     - from issue: ``ada_own_rsp_t``
     - an own response, held in a one-entry register until it is on the
       output slice
   * - ``own_ready_o``
     - to issue: ``logic``
     - the own-response register is empty
   * - ``drained_o``
     - to issue: ``logic``, combinational from the owed count and ``fwd_i``
     - nothing is owed and ``fwd_i`` is not valid
   * - ``tenant_i``
     - from csr: ``tenant_t``
     - beats of other tenants are dropped
   * - ``err_o``, ``ctr_row_error_o``, ``rsp_idle_o``
     - to csr
     - ``ROW_POISON``, ``ROW_DECERR`` or ``RSP_STRAY`` with the tag, a
       counted error response, and idle when nothing is owed, no own
       response waits and no stray is part way through

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - Owner
     - Organisation (full size)
     - Accesses per update
   * - state store
     - state
     - 262,144 x 39 bits (1,024 at layout size), 32 data and 7 SECDED bits,
       through ``bzt_ram_sp``
     - one read, one write
   * - gradient buffer
     - intake
     - 4 banks x 64 x 512 bits (48 rows used), ``bzt_queued_bank``
     - per bank, one write, one norm read, one scale read

The kit has a 2048 x 39 macro, and the wrapper maps every array whose word is
39 bits or narrower onto it: the state store takes 128 macros at full size and
one at layout size. Wider arrays keep their 256-bit-wide tiles. The gradient
banks go to 64 x 256 macros. The intake queue, flight queue, scalar queue,
payload queue and the per-tag bits are flops.

Reset
-----

``rst_ni`` resets every control register: the frame counter, queue pointers
and counts, the buffer ring, places, credit counts (downstream to
``ReqCredits`` and ``PayCredits``, every tenant's upstream response credits
to zero), the owed count, the valid pipelines of every lane and of the rate unit, the
fence, the counters, the error log and every register of the map. RAM
contents, queue data and lane data are not reset. None is read before it is
written, except the state store, whose contents the interface specification
declares unknown after any reset. ``host_req_ready_o`` is low in reset only.
``host_pay_tready_o`` and ``row_rsp_tready_o`` are low in reset and in the
first cycle after it.
