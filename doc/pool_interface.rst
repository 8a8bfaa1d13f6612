Pooling engine interface specification
======================================

The pooling engine turns bags of embedding-row indices into pooled rows. It
computes the forward pass of an embedding bag in sum mode with a weight per
entry, and in training it also computes the backward pass, turning each bag's
output gradient into weighted row updates. You send it index entries, each
naming a table, a row and an FP32 weight, with the last entry of a bag marked.
For a forward bag the engine fetches the rows and returns their weighted sum
on the output port. For a backward bag it takes one gradient row on the
gradient port and sends every row of the bag an update scaled by the entry's
weight. Rows are fetched and updated on a row port that speaks the host
protocol of the Bizerte-ERC cache for one tenant, so the engine can drive the
cache directly, share it with other engines through an arbiter, or drive any
row server that keeps that protocol. Software sets the tenant and the format
of each table through an APB4 register file.

Two tops are built from one core:

* ``bzt_pool_train_top`` takes forward and backward bags. It has the gradient
  port and the row payload port.
* ``bzt_pool_infer_top`` takes forward bags only. It has no gradient or
  payload port and no opcode, and it refuses backward entries.

Everything in this page is seen at the ports and registers. All ports are
synchronous to ``clk_i``. The engine must be reset together with the row
server it drives (section Reset).

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size (default)
     - Layout size
     - Meaning
   * - ``NumSlots``
     - 128
     - 32
     - slots of the reorder ring, which bounds the row requests outstanding.
       A power of two from 4 to 128
   * - ``NumTenants``
     - 8
     - 4
     - width of the credit vectors. It must equal the row server's
   * - ``ReqCredits``
     - 16
     - 16
     - request credits held after reset. It must equal the row server's
       request queue depth per tenant, and be at most 255
   * - ``PayCredits``
     - 8
     - 8
     - payload credits held after reset (training only). It must equal the
       row server's payload rows per tenant, and be at most 15

Ids on the ports keep their full-size widths in every build. Fixed sizes: 64
tables, an intake queue of 8 entries, and a gradient buffer of 4 rows in the
training top.

Ports
-----

Clock and reset
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - the single clock, 480 MHz
   * - ``rst_ni``
     - in
     - 1
     - active-low reset, shared with the row server. It asserts
       asynchronously and must be released synchronously to ``clk_i``

Index
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``idx_tvalid_i``
     - in
     - 1
     - AXI4-Stream valid
   * - ``idx_tready_o``
     - out
     - 1
     - low during reset and in the first cycle after it, while ``CTRL.enable``
       is clear, and while the intake queue has no room
   * - ``idx_tdata_i``
     - in
     - 96
     - one index entry (section Index entries and bags)
   * - ``idx_tlast_i``
     - in
     - 1
     - high on the last entry of a bag

Gradient (training top only)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``grad_tvalid_i``
     - in
     - 1
     - AXI4-Stream valid
   * - ``grad_tready_o``
     - out
     - 1
     - low during reset and in the first cycle after it, and while the
       gradient buffer has no room
   * - ``grad_tdata_i``
     - in
     - 512
     - gradient beat in the bag's format, element 0 in the low bits
   * - ``grad_tlast_i``
     - in
     - 1
     - high on the fourth beat of a row and only there. The engine counts
       beats and checks this bit only with assertions in simulation

Output
~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``out_tvalid_o``
     - out
     - 1
     - AXI4-Stream valid
   * - ``out_tready_i``
     - in
     - 1
     - AXI4-Stream ready, may be low at any time
   * - ``out_tdata_o``
     - out
     - 512
     - pooled row beat, or zero for a backward bag
   * - ``out_tlast_o``
     - out
     - 1
     - last beat of a bag
   * - ``out_tuser_o``
     - out
     - 19
     - ``{bag_id[15:0], direction, status[1:0]}``, valid on every beat

Row request
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``req_valid_o``
     - out
     - 1
     - a request is presented. It stays high with every field unchanged until
       it is accepted
   * - ``req_ready_i``
     - in
     - 1
     - the request is accepted in a cycle in which valid and ready are both
       high. Tie it high when the engine drives the cache directly
   * - ``req_tenant_o``
     - out
     - 3
     - the tenant in ``TENANT``
   * - ``req_table_o``
     - out
     - 6
     - table of the entry
   * - ``req_row_o``
     - out
     - 28
     - row index of the entry
   * - ``req_tag_o``
     - out
     - 7
     - the entry's slot, below ``NumSlots``
   * - ``req_opcode_o``
     - out
     - 1
     - 0 lookup, 1 update (training top only)
   * - ``req_credit_i``
     - in
     - ``NumTenants``
     - one pulse returns one request credit. Only the bit of the engine's
       tenant is counted

Row payload (training top only)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``pay_tvalid_o``
     - out
     - 1
     - AXI4-Stream valid
   * - ``pay_tready_i``
     - in
     - 1
     - AXI4-Stream ready
   * - ``pay_tdata_o``
     - out
     - 512
     - scaled gradient beat in the row's format, element 0 in the low bits
   * - ``pay_tid_o``
     - out
     - 3
     - the tenant in ``TENANT``
   * - ``pay_tlast_o``
     - out
     - 1
     - high on the fourth beat of a payload
   * - ``pay_credit_i``
     - in
     - ``NumTenants``
     - one pulse returns one payload credit. Only the bit of the engine's
       tenant is counted

Row response
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``rsp_tvalid_i``
     - in
     - 1
     - AXI4-Stream valid
   * - ``rsp_tready_o``
     - out
     - 1
     - low during reset and in the first cycle after it, high from then on
   * - ``rsp_tdata_i``
     - in
     - 512
     - row beat
   * - ``rsp_tid_i``
     - in
     - 3
     - tenant
   * - ``rsp_tlast_i``
     - in
     - 1
     - last beat of the response
   * - ``rsp_tuser_i``
     - in
     - 10
     - ``{tag[6:0], opcode, status[1:0]}``. Tag and opcode are read from
       the first beat of a response and ignored on its later beats, status
       from the last beat only
   * - ``rsp_credit_o``
     - out
     - ``NumTenants``
     - one pulse grants one response credit. Only the bit of the engine's
       tenant ever pulses

Registers (APB4)
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - byte address. Bits 1:0 are ignored
   * - ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 32, 4, 3
     - write data, strobes and protection. ``pprot_i`` is not checked
   * - ``pready_o``, ``prdata_o``, ``pslverr_o``
     - out
     - 1, 32, 1
     - ``pready_o`` is low in the first cycle of the access phase and high in
       the second, so every access takes three cycles
   * - ``irq_o``
     - out
     - 1
     - level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` not zero

Index entries and bags
----------------------

Each beat of the index port carries one entry. Bits not listed are reserved
and ignored.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - ``weight``
     - FP32 weight of the row
   * - 59:32
     - ``row``
     - row index in the table
   * - 69:64
     - ``table``
     - table
   * - 72
     - ``direction``
     - 0 forward, 1 backward
   * - 73
     - ``empty``
     - the entry names no row
   * - 95:80
     - ``bag_id``
     - carried to the output

A bag is the run of entries from the first entry after reset, or after an
entry with ``idx_tlast_i`` high, up to and including the next entry with
``idx_tlast_i`` high. A bag has no size limit. Its first entry sets the bag's
direction, its bag id, and its format, which is the format bit of the first
entry's table in ``FORMAT_LO`` or ``FORMAT_HI``. The bag id fields of later
entries are ignored. Every bag in the inference top is a forward bag.

A bag with no rows is sent as a single entry with ``empty`` and
``idx_tlast_i`` set. An empty entry sends nothing on the row port, and its row
and weight are ignored. Its table still sets the bag's format when it is the
first entry. Empty entries are meant for bags without rows, but one may stand
anywhere in a bag, and it then adds nothing.

A non-empty entry is refused when the first of these that applies holds:

* it is a backward entry in the inference top (``BACKWARD``),
* its direction differs from its bag's (``DIRECTION``),
* its table's format differs from its bag's (``FORMAT``).

A refused entry sends nothing on the row port, sets its bag's status to
DECERR and is logged with the code in parentheses. The first entry of a bag
in the training top is never refused. Empty and refused entries still count
for bag framing, so a bag ends at its ``idx_tlast_i`` whatever its entries
sent.

Gradient rows
-------------

Every backward bag consumes exactly one gradient row, whatever its entries,
empty and refused ones included. The n-th row on the gradient port belongs to
the n-th backward bag on the index port. Forward bags consume none. A row is
four beats in the bag's format, 16 FP32 or 32 BF16 elements a beat, element
i of beat b being element 16b + i (FP32, bits 32i+31:32i) or 32b + i (BF16,
bits 16i+15:16i) of the row.

The engine buffers up to four gradient rows (16 beats) and takes rows ahead
of their bags. Every entry of a backward bag waits until the bag's whole row
is in the buffer, and the entries behind it wait too, so the index port can
stop while a gradient row is missing. A row's space is freed once the last
entry of its bag has taken its slot and the last payload beat of every update
of the bag has been read from the row. The gradient port can therefore stop
until the index port has taken the entries of earlier backward bags. The
next backward bag does not wait for that release when its own row is already
in the buffer.

You must keep the two streams independent in this sense:

* A gradient row must not wait for the index port to accept entries of its
  own bag or of a later bag.
* Entries must not wait for the gradient port to accept the row of a later
  backward bag.

Two sources that each send their own stream in order meet both rules. A
source that breaks them can hang the engine, and only the engine.

Row port
--------

Requests
~~~~~~~~

The engine sends one request for every lookup or update entry, in entry
order, at most one a cycle. A forward entry sends a lookup, and a backward
entry an update. The tag is the entry's slot. Slots are taken in entry order
as a ring, so tags cycle through 0 to ``NumSlots`` - 1, and a tag is not
reused until the response to its earlier request has been taken and
processed.

The engine starts with the credits given in section Reset. It presents a
request only while it holds a request credit, and spends one with
each request. Every cycle in which ``req_credit_i`` is high at the engine's
tenant returns one credit. Payload credits work the same way on
``pay_credit_i``, and an update is presented only while the engine also
holds a payload credit, which it spends with the update. The row server must
never return more credits than were spent. A pulse that returns a credit
never spent leaves its count at the start value and is logged as
``CREDIT_SURPLUS`` (section Errors), so the counts never rise above their
start values.

The engine grants one response credit with every request, as a pulse on
``rsp_credit_o`` in the first cycle in which the request is presented. The
credits granted and not yet spent never exceed ``NumSlots``, which is below
the cache's limit of 255.

Payloads
~~~~~~~~

Every update is followed by its payload: four beats with ``pay_tid_o`` set
to the tenant and ``pay_tlast_o`` on the fourth. Payloads leave in the order
of the update requests. Beat 0 of a payload leaves no earlier than the cycle
after its request is accepted, and the beats of one payload leave in order.
``pay_tvalid_o`` and the beat stay unchanged until ``pay_tready_i`` is high.

Responses
~~~~~~~~~

The engine takes every beat on the response port and ignores the beats whose
``rsp_tid_i`` is not its tenant. A response is the run of beats of the
engine's tenant up to and including a beat with ``rsp_tlast_i`` high. A
lookup response has four beats, beat k holding beat k of the row, and an
update response has one. The status is read from the last beat. Status 3,
which the cache never sends, is taken as DECERR.

A response is checked at its first beat. Its tag must name a slot whose
request has been presented and has had no response taken, and its opcode
must be that request's. A response is taken at its last beat, so a second
response to the same slot fails the tag check however soon it follows the
first. A response that fails either check is dropped whole and logged as
``RSP_TAG`` or ``RSP_OPCODE``. Its length is checked beat by beat: a response
that ends before its expected last beat, or does not end on it, is dropped
and logged as ``RSP_LENGTH`` at the beat where this is seen. The beats after
that beat, up to the next ``rsp_tlast_i``, are dropped with it. A response
dropped for its length is not taken, so its slot still waits, and a later
response of the right length to that slot is taken as usual.

A change of ``TENANT`` ends the response under way, and the first beat of the
new tenant starts a new response. A response of the old tenant cut short in
this way cannot hide the first response of the new one.

Responses may come in any order. The output does not depend on their order or
timing.

Output
------

Bags leave the output port in the order of their first entries on the index
port, one whole bag after another.

.. list-table::
   :header-rows: 1

   * - Bag
     - Output
   * - forward
     - four beats in the bag's format, laid out as a gradient row (section
       Gradient rows), ``out_tlast_o`` on the fourth
   * - backward
     - one beat of zero data with ``out_tlast_o``, sent once every update of
       the bag has its response
   * - forward, with no row sent
     - four beats of zero, which is +0.0 in either format

``out_tuser_o`` carries the bag's id (section Index entries and bags),
direction and status on every beat. The direction is that of the first
entry in the training top, and forward in the inference top, also for a bag
whose first entry has the backward bit set and is refused. The status is the
worst of its entries' outcomes, DECERR over POISON over OKAY. A row response
brings its own status, a refused entry brings DECERR, and an empty entry
brings OKAY. When the status is not OKAY the data of a forward bag is the sum
of the rows that arrived, error responses included, and must not be used.

Arithmetic
----------

A forward bag with entries i = 1 to n and rows x\ :sub:`i` gives, for every
element e of the row,

``out[e] = R(...((+0.0 + p1[e]) + p2[e]) + ... + pn[e])``, where
``pi[e] = round32(w_i x x_i[e])``

Each sum is rounded to FP32, in entry order. Empty and refused entries add no
term. BF16 elements are widened to FP32 exactly before the multiply. R is the
identity for an FP32 bag, and a single rounding to BF16 for a BF16 bag. The
result equals NumPy float32 multiplication and accumulation in entry order,
followed by an ml-dtypes bfloat16 cast.

A backward bag with gradient row g sends each update entry i the payload
``R(round32(w_i x g[e]))``. For a BF16 bag this rounds twice, as a NumPy
float32 multiply followed by an ml-dtypes cast does, and the result can
differ from the exact product rounded once.

Every rounding is to nearest with ties to even. Subnormal inputs and results
are kept, never flushed. A result whose rounded magnitude exceeds the largest
finite value becomes infinity of its sign. Additions follow the cache's
accumulator (Gradient accumulator, section Arithmetic). Because the
accumulator starts at +0.0, a forward bag whose products are all -0.0 gives
+0.0.

.. list-table:: Special products
   :header-rows: 1

   * - Operands
     - Product
   * - either operand NaN
     - canonical quiet NaN
   * - infinity and zero
     - canonical quiet NaN
   * - infinity and a nonzero value
     - infinity, with the exclusive OR of the signs
   * - zero and a finite value
     - zero, with the exclusive OR of the signs

Every NaN result is the canonical quiet NaN, ``0x7FC00000`` in FP32 and
``0x7FC0`` in BF16, also after the rounding to BF16. The NaN bits of NumPy
depend on the host, so a reference model must map every NaN to the canonical
one after each multiply, add and cast.

Flow control
------------

Nothing is dropped on backpressure. Each port stops as follows.

.. list-table::
   :header-rows: 1

   * - Port
     - Stops when
   * - index
     - ``CTRL.enable`` is clear, or the intake queue is full because the
       entry at its head cannot take its slot
   * - entry at the head of the intake queue
     - the ring is full, no request credit is held, or a request waits for
       ``req_ready_i``. An update also waits for a payload credit and for
       room in the payload queue, which fills while ``pay_tready_i`` is low.
       Every entry of a backward bag waits for the bag's gradient row
   * - gradient
     - four rows are buffered
   * - row request
     - as the entry at the head
   * - row payload
     - ``pay_tready_i`` is low
   * - row response
     - never. Each request's slot is held before the request leaves, so
       every response has room
   * - output
     - ``out_tready_i`` is low. This fills the output queue, then stops the
       drain of the ring, which then fills and stops new entries and the
       index port

A slow response holds back its own bag and the bags after it on the output,
but the entries after it keep sending requests until the ring is full.

Registered boundary
-------------------

Every input port is captured in a register before any logic, and every
output port is driven from a register. The ready inputs of the engine's own
streams (``req_ready_i``, ``pay_tready_i``, ``out_tready_i``) drive only
register enables, the place counts of the queues they drain, and single
flops through one gate: the response credit, the counter events and the
return of payload and output places. The ready outputs are registers too, so
``idx_tready_o`` and ``grad_tready_o`` follow the room of the cycle before,
and the engine keeps room for the transfer already under way when they fall.
A transfer taken in a cycle only selects between two answers prepared for the
next cycle, so the intake queue can fill all its 8 entries and the gradient
buffer all its 16 beats.

The boundary adds one cycle where a transfer enters the engine and one where
a result leaves it. Every cycle count in this page includes them. An APB
access takes three cycles: the setup cycle, a wait cycle with ``pready_o``
low, and the access cycle with ``pready_o`` high.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A lookup of a row in a forward bag after an update of that row in an
       earlier backward bag
     - the lookup returns the row with the update applied. The engine sends
       requests in entry order, and the cache keeps the order of one tenant's
       requests to one row
   * - An update of a row after a lookup of it in an earlier bag
     - the lookup returns the row without the update
   * - The same row twice in one forward bag
     - two lookups. Both rows are added in entry order, each with its own
       weight, whatever the order of their responses
   * - The same row twice in one backward bag
     - two updates, each with its own payload, applied by the row server in
       entry order as two separately rounded additions
   * - Responses out of entry order
     - order free at the response port. Outputs and payloads are unchanged
   * - A gradient row before, between or after the entries of its bag
     - the same payloads and output. Only the stalls differ, provided the
       source keeps the rules of section Gradient rows
   * - A ``TENANT`` write while the engine is not idle
     - refused with ``PSLVERR`` and logged as ``TENANT``. Traffic goes on
       unchanged with the old tenant
   * - A ``TENANT`` write while the engine is idle
     - taken at the end of the wait cycle. Requests and payloads presented
       after the access cycle carry the new tenant, and the engine then takes
       responses and credits of the new tenant only. A stray response of the
       old tenant still under way ends there (section Responses). If the write
       falls between the entries of a bag, the rest of the bag uses the new
       tenant
   * - A ``FORMAT_LO`` or ``FORMAT_HI`` write under traffic
     - entries accepted in or after the access cycle use the new format.
       Entries accepted earlier may use either, and an entry that holds its
       slot keeps its own. A bag that then mixes formats is DECERR, with its
       later entries refused as ``FORMAT``
   * - ``CTRL.enable`` cleared under traffic
     - no entry is accepted after the access cycle of the write. Entries
       already accepted are processed, and a bag cut off waits for its other
       entries until the engine is enabled again
   * - A credit pulse in the cycle in which a credit is spent
     - both are counted
   * - A counter or the error log cleared in the cycle of an event on it
     - the clear takes effect first and the event is still counted or logged
   * - ``IRQ_STATUS`` written in the cycle of an error event
     - the bit set by the event stays set
   * - Entries of one engine naming a table its tenant does not own
     - the cache answers DECERR, so the bag is DECERR

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - Row response with status POISON
     - the bag is at least POISON, logged as ``ROW_POISON``
   * - Row response with status DECERR, or status 3
     - the bag is DECERR, logged as ``ROW_DECERR``
   * - Refused entry (section Index entries and bags)
     - nothing sent for it, the bag is DECERR, logged
   * - Response with a tag that names no slot waiting for a response, or
       with an opcode other than its request's
     - dropped whole, logged as ``RSP_TAG`` or ``RSP_OPCODE``
   * - Response of the wrong length
     - dropped, logged as ``RSP_LENGTH``
   * - Response of another tenant
     - ignored, not logged
   * - Gradient row late or missing
     - the entries of its bag and every later entry wait. Only this engine
       stalls
   * - ``TENANT`` write with all strobes set, while not idle or with bits
       2:0 at or above ``NumTenants``
     - refused with ``PSLVERR``, no effect, logged as ``TENANT``
   * - Any write with strobes other than ``4'hF``, at any address, listed or
       not (``TENANT`` included), or a write to a read-only register
     - ``PSLVERR``, no effect, not logged
   * - Credit pulse at the engine's tenant that returns a credit never
       spent
     - the count stays at its start value, logged as ``CREDIT_SURPLUS``

A dropped response leaves the state of every slot as it was, so a slot that
was waiting for a response still waits. The cache never sends such a
response, so a dropped response means the engine and the row server
disagree, and unless a correct response to the waiting slot follows, the
ring stops at that slot until both are reset. Every error event adds one to
``ERR_COUNT`` and sets ``IRQ_STATUS[0]``.

The engine counts a pulse on ``req_credit_i`` or ``pay_credit_i`` in the
cycle after it. If the count of that kind (``STATUS`` request or payload
credits) is then at its start value, no credit of that kind is out, so the
pulse returns a credit that was never spent, also in a cycle in which an
entry takes its slot and spends a credit. The pulse is not counted, so the
count stays at its start value, less the credit spent in that cycle. A cycle with a surplus
pulse on either input or on both is one ``CREDIT_SURPLUS`` event. A surplus
pulse in cycle P is in the log, ``ERR_COUNT``, ``IRQ_STATUS`` and ``irq_o``
from cycle P + 3. The engine and the row server no longer agree on the
credits, so reset both.

Error log
~~~~~~~~~

The log keeps the first error event after a clear: its code and tag in
``ERR_STATUS``, its row in ``ERR_ROW`` and its bag id in ``ERR_BAG``. The bag
id is that of the bag's first entry, also for a refused later entry, whose own
bag id field is ignored. Fields that the table below does not name for the
event read zero. An event that finds the log holding an error sets
``overflow``. When several events occur in one cycle, the one of highest
priority is logged and the others set ``overflow``. ``ERR_CLEAR`` zeroes the
log and ``ERR_COUNT``.

Row errors are logged when their slot is drained, in entry order, not when
the response arrives. Refused entries are logged when they are framed,
before they take a slot. Response errors are logged as they are seen: an
error shown by a beat accepted in cycle R is in the log, ``ERR_COUNT``,
``IRQ_STATUS`` and ``irq_o`` from cycle R + 3, so a read whose wait cycle is
R + 3 or later returns it.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Priority in one cycle
     - Fields
     - Event
   * - 1
     - ``ROW_POISON``
     - 2
     - tag, table, row, bag
     - row response with status POISON
   * - 2
     - ``ROW_DECERR``
     - 2
     - tag, table, row, bag
     - row response with status DECERR or 3
   * - 3
     - ``FORMAT``
     - 3
     - table, row, bag
     - entry refused for its table's format
   * - 4
     - ``DIRECTION``
     - 3
     - table, row, bag
     - entry refused for its direction
   * - 5
     - ``BACKWARD``
     - 3
     - table, row, bag
     - backward entry refused by the inference top
   * - 6
     - ``RSP_TAG``
     - 1 (highest)
     - tag
     - response to a slot not waiting for one
   * - 7
     - ``RSP_LENGTH``
     - 1
     - tag
     - response of the wrong length
   * - 8
     - ``RSP_OPCODE``
     - 1
     - tag
     - response whose opcode is not its request's
   * - 9
     - ``TENANT``
     - 4
     - none
     - ``TENANT`` write refused
   * - 10
     - ``CREDIT_SURPLUS``
     - 5 (lowest)
     - none
     - request credit, payload credit or both returned never spent

At most one event of each priority occurs in a cycle.

Reset
-----

The engine and the row server it drives share one reset. The credit counts,
the row server's count of payload beats per tenant and the tags in flight are
state split between the two, and no reset of one side alone can restore them.
If the engine alone is reset, a response to a request sent before the reset
can be taken as the data of a new request with the same tag, and the row
server can pair later payload beats with the wrong updates. This is not
supported. Reset the sources of the index and gradient streams and the
consumer of the output with the engine, or have them restart at a bag
boundary and discard a bag whose last output beat has not been seen.

While ``rst_ni`` is low every valid, ready and credit output, ``pready_o``
included, and ``irq_o`` are low, and every input is ignored. An APB access
under way is dropped, and the APB master must start it again. A reset in
mid-traffic drops every entry, gradient row, slot, payload and output beat
held.

After reset:

* the engine holds ``ReqCredits`` request credits and ``PayCredits`` payload
  credits and has granted no response credit,
* the ring, the intake queue, the gradient buffer and the output are empty,
  and the next entry starts a bag,
* every register holds its reset value, so ``CTRL.enable`` is clear.

The first cycle after reset is the cycle that ends at the first rising edge
of ``clk_i`` at which ``rst_ni`` is high, and the second cycle is the one
after it. The ready outputs are registers, so they are still low in the first
cycle. An access in the first cycle has the outcome below.

.. list-table:: Access in the first cycle after reset
   :header-rows: 1

   * - Port
     - Outcome
   * - index
     - not accepted, since ``idx_tready_o`` is low. An entry is accepted only
       after ``CTRL.enable`` has been written
   * - gradient
     - not accepted. ``grad_tready_o`` rises in the second cycle
   * - row response
     - not accepted. ``rsp_tready_o`` rises in the second cycle, and a row
       server reset at the same time has nothing to send
   * - credit inputs
     - a pulse of another tenant is ignored. A pulse at the engine's own
       tenant returns a credit that was never spent, because the row server
       is reset with the engine, so it is a row-server error (section
       Errors): the count stays at its start value, and one
       ``CREDIT_SURPLUS`` event for the pulses of that cycle is in the log
       from the fourth cycle
   * - APB
     - a setup cycle is served as usual

Register map
------------

Every register is 32 bits. An access takes three cycles (section Registered
boundary). Read data, ``PSLVERR`` and the refusal of a ``TENANT`` write are
decided in the wait cycle from the state in that cycle, and a write takes
effect at the end of the wait cycle.

A write gets ``PSLVERR`` and has no effect in these cases:

* its strobes are not ``4'hF``, at any address, listed or not,
* it goes to a read-only register,
* it is a refused ``TENANT`` write.

Reads never get ``PSLVERR``. Unlisted offsets read zero and ignore writes with
all strobes set without ``PSLVERR``. Write-only registers read zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x425A504C
     - engine identifier
   * - 0x004
     - ``CONFIG``
     - RO
     - build
     - [0] training, [7:4] ``NumTenants``, [15:8] ``NumSlots``, [23:16]
       ``ReqCredits``, [27:24] ``PayCredits`` (0 in the inference top),
       [31:28] gradient buffer rows (0 in the inference top)
   * - 0x008
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] error event
   * - 0x00C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [0] enable for the bit above
   * - 0x010
     - ``CTRL``
     - RW
     - 0
     - [0] enable. Entries are accepted only while it is set
   * - 0x014
     - ``TENANT``
     - RW, refused unless idle
     - 0
     - [2:0] tenant of every request, payload, credit and response. Bits
       31:3 are ignored, so at full size, with eight tenants, every value
       names a tenant, and a write of 0xFFFFFFF8 sets tenant 0
   * - 0x018
     - ``STATUS``
     - RO
     - 0x08100001 (training), 0x00100001 (inference), at the default
       credits
     - [0] idle, [15:8] slots held, [23:16] request credits held, [27:24]
       payload credits held, [30:28] gradient rows buffered
   * - 0x020
     - ``FORMAT_LO``
     - RW
     - 0
     - bit n is the format of table n, 0 FP32 and 1 BF16
   * - 0x024
     - ``FORMAT_HI``
     - RW
     - 0
     - bit n is the format of table 32 + n
   * - 0x030
     - ``ERR_STATUS``
     - RO
     - 0
     - [0] valid, [1] overflow, [7:4] code, [14:8] tag, [21:16] table
   * - 0x034
     - ``ERR_ROW``
     - RO
     - 0
     - [27:0] row of the logged error
   * - 0x038
     - ``ERR_BAG``
     - RO
     - 0
     - [15:0] bag id of the logged error
   * - 0x03C
     - ``ERR_COUNT``
     - RO
     - 0
     - error events since the last clear, saturating
   * - 0x040
     - ``ERR_CLEAR``
     - WO
     - 0
     - any write clears the log and ``ERR_COUNT``

The engine is idle when it holds no slot and holds all its request and
payload credits. ``STATUS.idle`` reads that state, and a ``TENANT`` write is
refused unless the engine is idle at the start of its wait cycle. Entries in
the intake queue and rows in the gradient buffer do not count, because they
have sent nothing yet. To change the tenant under a stream, clear
``CTRL.enable``, wait for ``STATUS.idle``, write ``TENANT`` and set
``CTRL.enable`` again.

Counters
~~~~~~~~

Each counter is 32 bits, wraps, and is cleared by a write of any value.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x080
     - ``FWD_BAGS``
     - forward bags whose last beat left the output port
   * - 0x084
     - ``BWD_BAGS``
     - backward bags whose beat left the output port
   * - 0x088
     - ``ROWS``
     - lookups accepted on the row request port
   * - 0x08C
     - ``UPDATES``
     - updates accepted on the row request port
   * - 0x090
     - ``ERR_BAGS``
     - bags that left the output port with a status other than OKAY
   * - 0x094
     - ``STALLS``
     - cycles in which the entry at the head of the intake queue waited for
       a slot, a request credit, ``req_ready_i``, a payload credit, room in
       the payload queue or its gradient row

Waits for the engine's own pacing are not counted, such as an update that
follows another by four cycles, the payload port's rate.

Targets
-------

The targets below hold at the top level at full size. The tests named measure
them. No result is recorded here yet.

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
     - Test
   * - Response-port cycles that carry a beat, forward bags of 1 to 64
       entries, FP32 and BF16 mixed, row server with a fixed 20-cycle
       latency and no backpressure, 20,000 rows
     - at least 95%
     - ``pool_perf_fwd``
   * - The same with a fixed 400-cycle latency
     - at least 95%
     - ``pool_perf_fwd_slow``
   * - Payload-port cycles that carry a beat, backward bags of 1 to 64
       entries, 20,000 updates
     - at least 95%
     - ``pool_perf_bwd``
   * - Output latency, from the last beat of a bag's last response, that row
       at the head of the ring, to the bag's first output beat
     - at most 16 cycles
     - ``pool_latency``
   * - Bags of one entry on the output, forward and backward, 2,000 of
       each, timed from the last beat of the 100th bag
     - one bag every four cycles
     - ``pool_perf_bags``
