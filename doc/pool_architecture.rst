Pooling engine microarchitecture
================================

The pooling engine is built from seven units around one reorder ring. An
entry is captured and framed into its bag by cmd, and takes the next slot of
the ring in issue, which sends its row request and, for an update, its
payload scaled by scale. Rob writes each response into the slot named by its
tag and drains the oldest complete slot, four beats in four cycles, into mac.
Mac multiplies each beat by the slot's weight and adds it to one of four beat
accumulators. At a bag's last slot the accumulators go to out, which rounds,
queues and sends the bag. Csr holds the registers. Every unit runs on
``clk_i`` and resets on ``rst_ni``. The package ``bzt_pool_pkg`` holds the
sizes, latencies, structs and enums named below, and the cache's ``bzt_pkg``
the types the two blocks share (``status_e``, ``format_e``, ``rsp_user_t``).
The FP32 and BF16 widths and types, their canonical NaNs and zeros and
``MulLatency`` are defined once in ``bzt_fp_pkg``, the package of the
arithmetic lanes, and ``bzt_pool_pkg`` passes them on.
What is seen at the ports is fixed by the Pooling engine interface
specification, and this page does not repeat it.

::

  index ----> cmd -------------------> issue -----------------> row request
  gradient -> (intake, framing,         (ring tail, credits,     rsp credits
               format check,             payload queue) -------> row payload
               gradient buffer)            |   ^   ^
                  |  gradient beats        |   |   | scaled beats
                  +-------------------> scale -----+
                                       alloc|   | slot free
                                            v   |
  row response -----------------------> rob (slot states, records,
                                             four beat banks, drain)
                                            | drain beats
                                            v
                                           mac (32 multiply lanes,
                                                four beat accumulators)
                                            | bag results
                                            v
                                           out (BF16 rounding, queue) --> output
  APB --> csr (registers, counters, error log)

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - Built in
   * - ``bzt_pool_csr``
     - APB4 registers, the tenant write check, counters, error log, interrupt
     - both
   * - ``bzt_pool_cmd``
     - index input register and intake queue, bag framing, format lookup and
       checks, gradient input register and gradient row buffer
     - both (no gradient buffer in inference)
   * - ``bzt_pool_issue``
     - slot allocation in entry order, credits, request issue, payload
       sequencing and the payload queue
     - both (no payload in inference)
   * - ``bzt_pool_scale``
     - 32 multiply lanes and 32 BF16 rounding lanes for the backward payload
     - training
   * - ``bzt_pool_rob``
     - response capture by tag into four beat banks, slot states and
       records, in-order drain, bag status, response checks
     - both
   * - ``bzt_pool_mac``
     - 32 multiply lanes, 32 FP32 add lanes, four beat accumulators, bag
       hand-off
     - both
   * - ``bzt_pool_out``
     - BF16 rounding of results, output queue, TUSER, output credits
     - both
   * - ``bzt_fp_mul``
     - one FP32 multiply lane, shared by scale and mac
     - leaf
   * - ``bzt_fp_narrow``
     - one FP32 to BF16 rounding lane, shared by scale and out
     - leaf
   * - ``bzt_queued_bank``
     - one RAM bank with a write queue that yields to reads, shared by rob,
       cmd's gradient buffer and the cache's payload buffer
     - leaf

Mac's add lanes are ``bzt_fp_add``, the cache's accumulator lane, with
``ManW`` 23 and ``NarrowRound`` clear. The core ``bzt_pool_core`` takes the
``Training`` parameter, and the tops ``bzt_pool_train_top`` and
``bzt_pool_infer_top`` set it and tie off the ports their variant lacks. RAMs
sit behind the cache's wrapper ``bzt_ram_sp``.

Sizes
-----

The build parameters are those of the interface specification (section
Parameters). The fixed sizes come from the package.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - ``IntakeDepth``
     - 8
     - entries in cmd's intake queue
   * - ``GradRows``
     - 4
     - rows of the gradient buffer
   * - ``PayQueueBeats``
     - 16
     - scaled payload beats queued in issue, 14 in a flop FIFO and two in the
       port's register slice
   * - ``OutQueueBeats``
     - 20
     - output credits rob starts with, one for each result beat held in out
       from the rounding register to the port
   * - ``BankQueueDepth``
     - 2
     - writes waiting per beat bank, in rob and in the gradient buffer
   * - ``MulLatency``
     - 4
     - operands of a multiply lane to its registered product
   * - ``AddLatency``
     - 3
     - operands of an add lane to the accumulator register
   * - ``MacLatency``
     - 7
     - drain beat to mac result
   * - ``ScaleLatency``
     - 6
     - gradient read request to scaled beat

Ids in the structs are sized for the full build. A smaller build leaves their
upper bits at zero.

The slot ring
-------------

Every entry takes one slot, in entry order, at most one a cycle, and the slot
number is the tag of its request. Issue owns the tail pointer and the count
of slots held. Rob owns the head pointer, the per-slot status
(``slot_status_t``, in flops) and the slot records (``pool_cmd_t``, in two
RAM banks). The ring is full when ``NumSlots`` slots are held.

.. list-table::
   :header-rows: 1

   * - Kind
     - State at allocation
     - Complete
   * - ``KIND_LOOKUP``, ``KIND_UPDATE``
     - ``SLOT_ISSUED``
     - once its response is written, with the response's status
   * - ``KIND_NONE`` (empty or refused)
     - ``SLOT_COMPLETE``
     - at allocation, with the record's status (OKAY or DECERR)

Every slot returns to ``SLOT_FREE`` once its four drain cycles are over.

Issue counts a slot held when it decides the allocation and releases one on
each ``slot_free`` pulse from rob. The release counts from the cycle after
the pulse, so a full ring takes its next entry in that cycle at the earliest.
``alloc_o`` leaves in the same cycle as the request reaches the output
register of the row port, so rob has marked the slot ``SLOT_ISSUED`` before
any response to it can reach rob. Rob frees a slot only after its last bank
read, so a reused tag cannot have its new response written over beats not yet
read.

The slot records are kept in two single-port RAM banks, the records of even
slots in one and those of odd slots in the other. An allocation writes its
record in any cycle, so issue never waits for a record read. Rob decides the
read of the next head's record in the cycle in which the current slot starts
its drain (D) and reads in D + 1. When an allocation writes the same bank in
that cycle, the read waits for D + 2, in which the bank is free, because an
allocation in D + 2 names the next slot, which is in the other bank. The
record is in rob's record register by D + 4 in either case, which is the
first cycle in which the next slot can start. When the next head has not
been allocated yet, rob makes no read. It takes the record straight from
``alloc_i`` into its record register in the cycle in which ``alloc_i`` names
that slot.

Entry and request path
----------------------

Cycles are counted from the cycle X of the entry's handshake on the index
port and from the cycle I in which issue takes it.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - X + 1
     - cmd's input register holds the entry, which is written into the
       intake queue at the end of the cycle. An empty queue is not bypassed
   * - X + 2 or later
     - cmd frames the entry at the head of the queue: first and last flags,
       the bag's direction, format and bag id, the format bit of its table
       and the checks. The result waits in ``cmd_o``
   * - I, X + 3 or later
     - issue takes ``cmd_o`` and decides the allocation, the credits and the
       request
   * - I + 1
     - the request is in the row port's output register, ``alloc_o`` is
       valid, and ``rsp_credit_o`` pulses if the request is presented in this
       cycle. For an update, ``grad_rd_o`` and ``scale_o`` ask for beat 0
   * - I + 2 to I + 4
     - beats 1 to 3 are read
   * - I + 5
     - ``grad_release_o`` pulses if the update is its bag's last entry
   * - I + 7 to I + 10
     - the scaled beats enter the payload queue

Issue takes the entry at the head of ``cmd_o`` only in a cycle in which all
of these hold. The last column says which waits ``ctr_stall_o`` counts for
the ``STALLS`` counter.

.. list-table::
   :header-rows: 1

   * - Condition
     - For
     - Stall
   * - a slot is free
     - every entry
     - yes
   * - ``tenant_hold_i`` is low
     - every entry
     - no
   * - the bag's gradient row is present (``grad_present_i``)
     - every entry of a backward bag
     - yes
   * - a request credit is held and the request output register has room
     - lookups and updates
     - yes
   * - a payload credit is held and the payload queue has four free places
     - updates
     - yes
   * - the previous update has no gradient read left after this cycle
     - updates
     - no

The request output register is the cache's two-entry ``bzt_reg_slice``,
whose room issue reads from a register. ``req_ready_i`` drives the slice and,
through one gate each, the response credit flop and the ``ROWS`` and
``UPDATES`` event flops. The request credit and, for an update, the payload
credit are spent in cycle I.

Payload sequencing
------------------

For an update taken in cycle I, issue reads beats 0 to 3 of its bag's row in
the gradient buffer in cycles I + 1 to I + 4 (``grad_rd_o``), with
``scale_o`` carrying the slot's weight and the bag's format in the same
cycles. Cmd returns each beat on ``grad_data_o`` one cycle later, and scale
returns the scaled beat on ``beat_o`` ``ScaleLatency`` cycles after its read
request. Issue reserves four places in the payload queue at I and releases
each in the cycle after its beat leaves on the payload port. The queue is a
14-entry flop FIFO in front of the cache's two-entry ``bzt_reg_slice``, which
drives the payload port, and the slice's two entries count as places. A
payload's beat 0 leaves no earlier than the cycle after its request is
accepted, so issue keeps a count of accepted updates whose payload has not
started. Sixteen places cover the round trip from the reservation to the
release at one update every four cycles.

The gradient buffer
-------------------

The buffer holds ``GradRows`` rows in four beat banks in cmd, bank k holding
beat k of every row, each bank a ``bzt_queued_bank`` of ``GradRows`` x 512
bits, the cache's bank with a write queue (the cache's microarchitecture,
section Ingress, gives its ports and rules). Cmd counts the beats of the
gradient port in fours and writes beat k of the tail row into bank k. Issue's
reads take priority. A write that meets a read in its bank waits in a
two-entry queue for that bank and is written in the bank's next free cycle.
A row is complete once the bank reports the write of its beat 3 as made.

Rows are used in order, because backward bags leave cmd in order. Cmd keeps
two row pointers: the head row, which is the oldest row not yet freed, and
the row of the next backward entry, which is the head row plus the number of
backward bags whose last entry has left cmd and whose row is not yet freed. ``grad_present_o`` is the
registered state "the row of the next backward entry is complete, and fewer
than ``GradRows`` bags wait for their row to be freed". After a bag's last
entry leaves cmd, it shows the next row, so a backward bag whose row is
already in the buffer follows the bag before it without waiting for that
bag's release. When an update leaves cmd for issue, cmd latches the row of
the next backward entry, and the update's four reads use that row.

Issue pulses ``grad_release_o`` once for every backward bag: in the cycle
after its read of beat 3 if the bag's last entry is an update, or in the
cycle after it takes the bag's last entry if that entry is ``KIND_NONE``. If
both fall in one cycle, the second pulse follows in the next cycle. Cmd
counts the pulses and frees the head row for each, one row a cycle, but holds
a release back while an update still has beats of the head row to read. This
happens when a backward bag ends in a ``KIND_NONE`` entry right behind an
update, or when a later bag's release comes before an earlier bag's last
read. An empty or wholly refused backward bag therefore frees its row too,
and no row is freed before all its payload beats have been read.

Cmd counts the beats held, from its input register until their row is freed.
``grad_tready_o`` is high in a cycle if, at the end of the cycle before, the
beats held left room for one more, with a place kept for a beat taken in that
cycle. The beat taken only selects between the two compares, so the buffer
fills all 16 places.

Response capture
----------------

Rob's input register holds each response beat for one cycle R + 1, where R is
the cycle of the handshake. In that cycle rob drops beats of other tenants and
follows the response beat by beat. At its first beat rob checks the tag
against the slot's state and its own response-taken bit, and the opcode
against the slot's kind. The tag and opcode of later beats are not read. A
failed check raises ``rsp_err_o`` in R + 2 with the response's tag and drops
the rest of the response up to its last beat. A lookup beat that passes is
written into beat bank k at the slot's address. An update's one beat carries
no data and writes no bank.

Each slot has a response-taken bit, cleared at allocation and set at the last
beat of a lookup response that passed. A lookup becomes complete only once
its beat 3 is in its bank, which can wait in a bank queue, and in that time
the bit makes a repeated response fail the tag check. A length error is
seen at the beat where the response ends early or fails to end. Rob raises
``RSP_LENGTH`` and drops the rest of the response, and the beats already
written stay in their banks. The slot still waits, and a later response of
the right length overwrites them.

Rob compares ``tenant_i`` with its value in the cycle before. A change ends
the response that rob follows, so the new tenant's first beat is checked as
the first beat of a response.

Rob owns four beat banks, bank k holding beat k of every slot, each a
``bzt_queued_bank`` of ``NumSlots`` x 512 bits. The drain's reads take
priority. A response write that meets a drain read in its bank waits in a
two-entry queue for that bank. Each bank receives at most one response write
in two cycles, because a lookup response has its beats in order and a
response of one beat is never written, and its drain reads come one in four
cycles, so two entries are enough. An assertion checks that a queue never
overflows. A slot becomes ``SLOT_COMPLETE`` in the cycle after the write of
its beat 3 has been made, or for an update in the cycle after its beat is
taken, with the status of the response's last beat. So a drain read never
comes before the write of the same beat.

Drain
-----

Rob drains the head slot when all of these hold:

* it is ``SLOT_COMPLETE`` and its record is in rob's record register,
* the previous slot's four drain cycles are over,
* if it is its bag's last slot, rob holds output credits for the bag's
  output, four beats for a forward bag and one for a backward bag.

A drain takes four consecutive cycles D to D + 3, in which a lookup slot
reads bank k in cycle D + k. Rob presents ``drain_o`` in D + 1 to D + 4, one
beat a cycle, with ``data`` straight from the bank RAM and every other field
from registers. Slots of other kinds give the same four beats without data.
The ``data`` field is undefined on beats without data. The slot is freed and
``slot_free_o`` pulses in D + 4. Rob keeps the status of the bag so far, the
worst of its slots' statuses in drain order, and puts it on the beats of
every slot, so the beats of the bag's last slot carry the bag's status. A
lookup or update slot with a row error raises ``row_err_o`` in D + 1 with the
tag, table, row and bag id from its record. Empty and refused slots never
raise it, because cmd has logged the refusals.

Output credits start at ``OutQueueBeats``. Rob spends four or one when it
starts a bag's last slot, and out returns one on ``out_free_o`` for every
beat that leaves the output port. Twenty beats cover the round trip from the
spend to the return at one bag every four cycles.

The accumulate loop
-------------------

Lane i of mac takes element i of the beat: bits 32i+31:32i in FP32 (lanes 0
to 15) or bits 16i+15:16i widened to FP32 in BF16 (lanes 0 to 31). Every lane
multiplies its element by the slot's weight in a ``bzt_fp_mul`` lane and
adds the product to accumulator k of the lane, k being the beat index.
Cycles are counted from the cycle E in which the drain beat is on
``drain_i``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - E
     - the multiply lanes take the weight and the elements
   * - E + 3
     - the other add operand, +0.0 on the first slot of a bag or accumulator
       k otherwise, is picked into a register at the end of the cycle
   * - E + 4
     - the products are registered. The add lanes take each product and the
       picked operand
   * - E + 6
     - the add lanes round. Accumulator k and, on the bag's last slot, the
       result register are written at the end of the cycle
   * - E + 7
     - accumulator k holds the sum. On the bag's last slot ``result_o``
       carries it to out from the result register in this cycle

Beat k of the next slot is on ``drain_i`` at E + 4 at the earliest, and its
operand pick at E + 7 reads accumulator k in the first cycle after the write.
No forwarding is needed, and the loop has no cycle to spare. An assertion
checks that no add into accumulator k is still under way when it is picked.
A beat without data has no product, and the multiply lane's -0.0 is added in
its place, which leaves any accumulator unchanged and makes a first slot
+0.0. In an FP32 bag lanes 16 to 31 compute values that are never used.

For a forward bag, mac presents four results, beats 0 to 3, in the cycles
E + 7 of the last slot's beats. For a backward bag it presents one result,
beat 0 with zero lanes, at E + 7 of the last slot's beat 0. Out must take a
result in the cycle it is presented. The next bag starts from +0.0 without a
gap, because its first slot's adds take +0.0 in place of the accumulator.

Output
------

Out registers each result through one rounding stage. For an FP32 bag it
takes lanes 0 to 15 as they are. For a BF16 bag 32 ``bzt_fp_narrow`` lanes
round lanes 0 to 31. Out forces the data of a backward bag's beat to zero.
The beat then enters the output queue, 19 flops of data, TLAST and TUSER
behind the output register of the port, or goes straight into the output
register when the queue is empty and the register is free or being emptied.
Rob's output credits cover every beat from the rounding register to the
port. ``out_free_o`` pulses once for every beat that leaves, and the bag
counters pulse for the last beat of each bag, both in the cycle after the
beat leaves.

.. list-table:: Output latency
   :header-rows: 1

   * - Cycle
     - Step
   * - R
     - last beat of the bag's last response on the response port, with that
       slot at the head of the ring
   * - R + 1
     - rob's input register, write of bank 3
   * - R + 2
     - slot complete, drain reads bank 0
   * - R + 3
     - drain beat 0, multiply lanes take it
   * - R + 7
     - products, add lanes take them
   * - R + 9
     - accumulator 0 written
   * - R + 10
     - result beat 0 to out
   * - R + 11
     - rounding register
   * - R + 12
     - first beat on the output port

The limit is 16 cycles. A bank write that meets a drain read adds one cycle.

Unit interfaces
---------------

Every link below is a registered output of its producer unless it says
otherwise. A struct with a ``valid`` field is a one-cycle event, and the
consumer must take it in that cycle. Links with a ready signal say so. Each
unit holds the input registers and output registers of its own ports, and
these are not repeated.

.. list-table:: Port registers
   :header-rows: 1

   * - Unit
     - Ports
   * - cmd
     - index and gradient, with their ready outputs
   * - issue
     - row request, row payload, request and payload credits in,
       response credits out
   * - rob
     - row response, with its ready output
   * - out
     - output
   * - csr
     - APB and ``irq_o``

Csr
~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``enable_o``
     - to cmd: ``logic``
     - ``CTRL.enable``
   * - ``format_o``
     - to cmd: ``logic [NumTables-1:0]``
     - the format bit of every table
   * - ``tenant_o``
     - to issue, rob: ``tenant_t``
     - ``TENANT``
   * - ``tenant_hold_o``
     - to issue: ``logic``, combinational from csr's APB input registers
     - high in the wait cycle of every write to ``TENANT``, whatever its
       strobes
   * - ``status_i``
     - from issue: ``pool_status_t``
     - idle, slots held and credits held, as at the start of the cycle
   * - ``grad_rows_i``
     - from cmd: ``logic [GradRowCountW-1:0]``
     - gradient rows buffered
   * - ``cmd_err_i``, ``rsp_err_i``, ``row_err_i``, ``credit_err_i``
     - from cmd, rob and issue: ``pool_err_evt_t``
     - error events, at most one on each link a cycle
   * - ``ctr_row_i``, ``ctr_update_i``, ``ctr_stall_i``
     - from issue: ``logic``
     - one lookup or update accepted, one stall cycle
   * - ``ctr_fwd_bag_i``, ``ctr_bwd_bag_i``, ``ctr_err_bag_i``
     - from out: ``logic``
     - one bag sent, and whether its status was not OKAY

Csr takes each transfer into registers in its setup cycle through the
shared APB port (``bzt_apb_port``), and answers it in its wait cycle: read
data, ``PSLVERR`` and the tenant check come from the state in that cycle,
and a write takes effect at its end. ``tenant_hold_o`` keeps
issue from taking an entry in the wait cycle of a ``TENANT`` write, so
``status_i.idle``, which includes every allocation decided in the cycle
before, cannot go stale while the write is decided. Csr zeroes the fields
that an event's code does not name before it logs the event, so a unit may
leave them set.

Cmd
~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``cmd_valid_o``, ``cmd_o``, ``cmd_ready_i``
     - to and from issue: ``pool_cmd_t``, valid and ready
     - the framed entry. Issue takes it in a cycle in which both are high,
       and ``cmd_ready_i`` may be combinational in issue
   * - ``grad_present_o``
     - to issue: ``logic``
     - the row of the next backward entry is complete (section The gradient
       buffer)
   * - ``grad_rd_i``
     - from issue: ``pool_grad_rd_t``
     - read a beat of the row latched for the last update taken
   * - ``grad_data_o``
     - to scale: ``data_t``, straight from the bank RAM
     - the beat, one cycle after ``grad_rd_i``
   * - ``grad_release_i``
     - from issue: ``logic``
     - one backward bag is done. Cmd frees the head row once no update
       still reads it
   * - ``grad_rows_o``
     - to csr
     - rows buffered, complete or not
   * - ``err_o``
     - to csr: ``pool_err_evt_t``
     - ``FORMAT``, ``DIRECTION`` or ``BACKWARD``
   * - ``enable_i``, ``format_i``
     - from csr
     - as above

Cmd frames one entry a cycle. The first entry after reset, and the entry
after one with TLAST, has ``first`` set and loads the bag's direction (forward
in the inference top), format and bag id into registers that the bag's later
entries use. An empty entry becomes ``KIND_NONE`` with OKAY, a refused entry
``KIND_NONE`` with DECERR and an event on ``err_o``, and any other entry
``KIND_LOOKUP`` or ``KIND_UPDATE`` by the bag's direction. The format bit is
read when the entry leaves the intake queue, so an entry accepted on the port
in or after the access cycle of a format write sees the new bit. A refused
later entry's event carries the bag's id, not the entry's own field.

``idx_tready_o`` is high in a cycle if ``enable_i`` was set and, at the end of
the cycle before, the intake queue had room for one more entry, with a place
kept for an entry taken in that cycle. The entry taken only selects between
the two compares, so the queue fills all ``IntakeDepth`` places. With the
framed entry waiting in ``cmd_o``, cmd holds up to ``IntakeDepth`` + 1
entries that issue has not taken.

Issue
~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``alloc_o``
     - to rob: ``pool_alloc_t``, cycle I + 1
     - the slot taken and its record
   * - ``slot_free_i``
     - from rob: ``logic``
     - one slot drained
   * - ``grad_rd_o``
     - to cmd: ``pool_grad_rd_t``, cycles I + 1 to I + 4
     - gradient beat reads of an update
   * - ``scale_o``
     - to scale: ``pool_scale_t``, with ``grad_rd_o``
     - weight, format and beat index of each read
   * - ``scale_beat_i``
     - from scale: ``pool_beat_t``
     - scaled beat, ``ScaleLatency`` cycles after its ``scale_o``
   * - ``grad_release_o``
     - to cmd: ``logic``
     - one per backward bag, as in the gradient buffer section
   * - ``status_o``
     - to csr: ``pool_status_t``
     - ``idle`` is set when no slot is held and every credit is back
   * - ``ctr_row_o``, ``ctr_update_o``, ``ctr_stall_o``
     - to csr: ``logic``
     - lookup or update accepted on the row port, stall cycle
   * - ``credit_err_o``
     - to csr: ``pool_err_evt_t``, from a register
     - ``CREDIT_SURPLUS`` event, the cycle after a surplus return

Issue selects the bits of the engine's tenant from ``req_credit_i`` and
``pay_credit_i`` after their input registers, and counts each from its start
value without passing it. A return that finds its count at the start value,
in a cycle in which no entry taken spends a credit of its kind, is a
surplus: the count holds, and a register raises ``credit_err_o`` in the next
cycle, once for a cycle with either surplus or both. ``pay_tready_i`` drives the payload slice and,
through one gate, the flop that returns a reserved place. In the inference
top issue has no payload queue, no payload credits and no gradient links,
and every non-empty entry it takes is a lookup.

Scale
~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``scale_i``
     - from issue: ``pool_scale_t``, cycle G
     - one beat to scale
   * - ``grad_data_i``
     - from cmd: ``data_t``, cycle G + 1
     - the gradient beat
   * - ``beat_o``
     - to issue: ``pool_beat_t``, cycle G + ``ScaleLatency``
     - the payload beat in the bag's format

Each of 32 ``bzt_fp_mul`` lanes multiplies the weight by its element,
widened from BF16 where the format is BF16, as in mac. For an FP32 beat lanes
0 to 15 give the payload. For a BF16 beat 32 ``bzt_fp_narrow`` lanes round
the products to BF16 in one registered stage.

Rob
~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``alloc_i``
     - from issue
     - write the record and the slot status, and load the record register
       when rob waits for that slot's record
   * - ``slot_free_o``
     - to issue
     - as above
   * - ``tenant_i``
     - from csr: ``tenant_t``
     - responses of other tenants are dropped
   * - ``drain_o``
     - to mac: ``pool_drain_t``
     - drain beats, ``data`` straight from the bank RAM and undefined when
       ``has_data`` is clear, ``status`` the bag's so far on every slot
   * - ``out_free_i``
     - from out: ``logic``
     - one output credit back
   * - ``rsp_err_o``
     - to csr: ``pool_err_evt_t``, cycle R + 2
     - ``RSP_TAG``, ``RSP_OPCODE`` or ``RSP_LENGTH``, with the response's tag
   * - ``row_err_o``
     - to csr: ``pool_err_evt_t``, cycle D + 1
     - ``ROW_POISON`` or ``ROW_DECERR`` of the drained slot

Mac
~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``drain_i``
     - from rob: ``pool_drain_t``
     - drain beats, taken every cycle
   * - ``result_o``
     - to out: ``pool_result_t``, ``MacLatency`` cycles after the drain beat
     - a finished beat of a bag

Mac has 32 ``bzt_fp_mul`` lanes, 32 ``bzt_fp_add`` lanes and four
accumulators of 32 FP32 lanes in flops. It keeps no state of the bag beyond
the accumulators, since each drain beat carries ``first``, ``last``, the
bag's format, direction, bag id and status.

Out
~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``result_i``
     - from mac: ``pool_result_t``
     - taken in every cycle in which it is valid
   * - ``out_free_o``
     - to rob: ``logic``
     - one beat left the output port
   * - ``ctr_fwd_bag_o``, ``ctr_bwd_bag_o``, ``ctr_err_bag_o``
     - to csr: ``logic``
     - with the last beat of each bag

Out never refuses a result, because rob spends output credits for every beat
before the slot that makes it drains.

Leaf lanes
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Lane
     - Ports
     - Behaviour
   * - ``bzt_fp_mul``
     - ``clk_i``, ``rst_ni``, ``valid_i``, ``a_i`` and ``b_i`` (``fp32_t``),
       ``valid_o``, ``product_o`` (``fp32_t``)
     - FP32 product rounded to nearest even, registered, ``MulLatency``
       cycles after the operands, in four stages: classify the operands and
       normalise subnormal ones, four 12 x 12 partial products, sum and
       normalise, then denormalise, round and pack. Subnormals kept, special
       products and NaN as in the interface specification (section
       Arithmetic). ``product_o`` is -0.0 in every cycle in which
       ``valid_o`` is low, once the lane has been clocked. Only the valid
       pipeline is reset
   * - ``bzt_fp_narrow``
     - ``value_i`` (``fp32_t``), ``value_o`` (``bf16_t``)
     - combinational rounding to BF16, nearest even, subnormals kept, NaN to
       ``0x7FC0``, overflow to infinity
   * - ``bzt_fp_add``
     - as in the cache, ``ManW`` 23, ``NarrowRound`` clear, ``narrow_i`` low
     - FP32 sum. ``load_i`` enables its two register stages, and its output
       is taken into the accumulator in the cycle after the second

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - Owner
     - Organisation (full size)
     - Accesses
   * - beat banks
     - rob
     - 4 banks x 128 x 512 bits
     - per bank, one response write and one drain read per row on average
   * - slot records
     - rob
     - 2 banks x 64 x 90 bits (``pool_cmd_t``), even and odd slots
     - one write per slot taken, one read per slot drained
   * - gradient buffer
     - cmd
     - 4 banks x 4 x 512 bits
     - per bank, one write and one read per row

In a build with RAM macros the wrapper maps the beat banks to macros at both
sizes, and the slot records at full size. It leaves the gradient buffer, and
the slot records at the layout size, in flops. The slot
status, the intake queue, the payload queue and the output queue are flops.

Reset
-----

``rst_ni`` resets every control register: queue and ring pointers, the count
of slots held, the slot states (to ``SLOT_FREE``), the credit counts (to
``ReqCredits`` and ``PayCredits``), the output credits (to
``OutQueueBeats``), the payload queue reservations, the framing state (the
next entry is a bag's first), the valid pipelines of the lanes, the counters,
the error log and every register of the map. RAM contents, queue data and
the accumulators are not reset. None is read before it is written, and the
accumulators are loaded from +0.0 by the first slot of the first bag.

The outputs in and after reset, and the reset shared with the row server,
are given in the Pooling engine interface specification, section Reset.
``idx_tready_o``, ``grad_tready_o`` and ``rsp_tready_o`` are low in the first
cycle after reset because they are registers loaded from the state of the
cycle before.
