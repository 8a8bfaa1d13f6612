Adagrad engine interface specification
======================================

The Adagrad engine keeps the optimizer state of row-wise Adagrad on chip and
turns raw gradient updates into weight updates on their way from a gradient
source to the row server. It holds one FP32 state word m for every row of the
tables that software assigns to it. For each update of such a row it adds the
mean square of the gradient to m, computes the factor k = lr / (sqrt(m) +
eps), and forwards the update with the payload -k x g, which the row server
adds in place. Lookups and updates of other tables pass through unchanged.

The engine sits in the host protocol of the Bizerte-ERC cache for one tenant.
Upstream it presents the cache's host ports to its host, which can be the
pooling engine's row port or any other host of the cache. Downstream it is a
host of the cache, or of any row server that keeps the protocol, through a
row port like the pooling engine's. Software sets the tenant, the learning
rate and epsilon, the tables and their state regions, and initialises and
saves the state through an APB4 register file. The engine is usable alone,
with or without the pooling engine, and has one top, ``bzt_ada_top``.

Everything in this page is seen at the ports and registers. All ports are
synchronous to ``clk_i``. The engine must be reset together with its host
and its row server (section Reset).

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size (default)
     - Layout size
     - Meaning
   * - ``NumTenants``
     - 8
     - 4
     - width of the credit vectors on both sides. It must equal the host's
       and the row server's
   * - ``ReqCredits``
     - 16
     - 16
     - downstream request credits held after reset. It must equal the row
       server's request queue depth per tenant, and be at most 255
   * - ``PayCredits``
     - 8
     - 8
     - downstream payload credits held after reset. It must equal the row
       server's payload rows per tenant, and be at most 15
   * - ``StateRows``
     - 262,144
     - 1,024
     - words of the state store, a power of two

Ids on the ports and register fields keep their full-size widths in every
build. Fixed sizes: 64 tables, 16 upstream request credits and 8 upstream
payload credits (the cache's sizes, so a host written for the cache works
unchanged), a gradient buffer of 48 rows and a flight queue of 64 requests.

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
     - active-low reset, shared with the host and the row server. It asserts
       asynchronously and must be released synchronously to ``clk_i``

Host request
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``host_req_valid_i``
     - in
     - 1
     - a request is presented this cycle
   * - ``host_req_ready_o``
     - out
     - 1
     - low during reset and high from the first cycle after it, as
       ``rst_ni`` is. A request is taken in a cycle in which valid and ready
       are both high. A host with a ready input (the pooling engine) can be
       driven by it, and a host of the cache can ignore it
   * - ``host_req_tenant_i``
     - in
     - 3
     - tenant. Only the tenant in ``TENANT`` is served
   * - ``host_req_table_i``
     - in
     - 6
     - table
   * - ``host_req_row_i``
     - in
     - 28
     - row index in the table
   * - ``host_req_tag_i``
     - in
     - 7
     - returned with the response
   * - ``host_req_opcode_i``
     - in
     - 1
     - 0 lookup, 1 update
   * - ``host_req_credit_o``
     - out
     - ``NumTenants``
     - one pulse returns one request credit. Only the bit of the engine's
       tenant ever pulses

Host payload
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``host_pay_tvalid_i``
     - in
     - 1
     - AXI4-Stream valid
   * - ``host_pay_tready_o``
     - out
     - 1
     - low during reset and in the first cycle after it, high from then on
   * - ``host_pay_tdata_i``
     - in
     - 512
     - gradient beat in the table's format, element 0 in the low bits
   * - ``host_pay_tid_i``
     - in
     - 3
     - tenant
   * - ``host_pay_tlast_i``
     - in
     - 1
     - high on the fourth beat of a row and only there. The engine counts
       beats and checks this bit only with assertions in simulation
   * - ``host_pay_credit_o``
     - out
     - ``NumTenants``
     - one pulse returns one payload credit (one row). Only the bit of the
       engine's tenant ever pulses

Host response
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``host_rsp_tvalid_o``
     - out
     - 1
     - AXI4-Stream valid
   * - ``host_rsp_tready_i``
     - in
     - 1
     - AXI4-Stream ready, may be low at any time
   * - ``host_rsp_tdata_o``
     - out
     - 512
     - row beat from the row server, or zero for a response of the engine
   * - ``host_rsp_tid_o``
     - out
     - 3
     - tenant
   * - ``host_rsp_tlast_o``
     - out
     - 1
     - last beat of the response
   * - ``host_rsp_tuser_o``
     - out
     - 10
     - ``{tag[6:0], opcode, status[1:0]}``, as the row server sent it, or
       set by the engine for its own responses
   * - ``host_rsp_credit_i``
     - in
     - ``NumTenants``
     - one pulse grants one response credit to the tenant of its bit. Every
       bit is counted (section Requests and credits)

Row request
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``row_req_valid_o``
     - out
     - 1
     - a request is presented. It stays high with every field unchanged until
       it is accepted
   * - ``row_req_ready_i``
     - in
     - 1
     - the request is accepted in a cycle in which valid and ready are both
       high. Tie it high when the engine drives the cache directly
   * - ``row_req_tenant_o``
     - out
     - 3
     - the tenant in ``TENANT``
   * - ``row_req_table_o``, ``row_req_row_o``, ``row_req_tag_o``,
       ``row_req_opcode_o``
     - out
     - 6, 28, 7, 1
     - as received from the host
   * - ``row_req_credit_i``
     - in
     - ``NumTenants``
     - one pulse returns one request credit. Only the bit of the engine's
       tenant is counted

Row payload
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``row_pay_tvalid_o``
     - out
     - 1
     - AXI4-Stream valid
   * - ``row_pay_tready_i``
     - in
     - 1
     - AXI4-Stream ready
   * - ``row_pay_tdata_o``
     - out
     - 512
     - payload beat in the table's format, element 0 in the low bits
   * - ``row_pay_tid_o``
     - out
     - 3
     - the tenant in ``TENANT``
   * - ``row_pay_tlast_o``
     - out
     - 1
     - high on the fourth beat of a payload
   * - ``row_pay_credit_i``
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
   * - ``row_rsp_tvalid_i``
     - in
     - 1
     - AXI4-Stream valid
   * - ``row_rsp_tready_o``
     - out
     - 1
     - low during reset and in the first cycle after it. From then on it is
       low only while the response path toward the host is full
   * - ``row_rsp_tdata_i``, ``row_rsp_tid_i``, ``row_rsp_tlast_i``,
       ``row_rsp_tuser_i``
     - in
     - 512, 3, 1, 10
     - response beat, tenant, last beat, ``{tag[6:0], opcode, status[1:0]}``
   * - ``row_rsp_credit_o``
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

Rows and tables
---------------

A row is 64 FP32 or 128 BF16 elements in four beats, 16 FP32 or 32 BF16
elements a beat, element i of beat b being element 16b + i (FP32, bits
32i+31:32i) or 32b + i (BF16, bits 16i+15:16i) of the row. The format of a
table is its bit in ``TABLE_CTRL``, which must match the row server's format
for that table.

A table is an Adagrad table when its ``TABLE_CTRL.adagrad`` bit is set. Its
state region is ``TABLE_STATE_ROWS`` words from word ``TABLE_STATE_BASE`` of
the store, and row r of the table uses word base + r. An update of an Adagrad
table with r below the state row count is a stepped update. An update of an
Adagrad table with r at or above the count is answered DECERR by the engine
(section Responses to the host). An update of any other table is a raw
update, and its payload is forwarded unchanged, bit for bit. Lookups of every
table are forwarded unchanged.

Regions may overlap. The engine does not check it, and updates of rows that
share a word share its m in acceptance order.

Arithmetic
----------

For a stepped update of a row with D elements g\ :sub:`0` to
g\ :sub:`D-1` (D = 64 for FP32, 128 for BF16), the engine computes, with
every step rounded to FP32 to nearest, ties to even:

1. q\ :sub:`e` = g\ :sub:`e` x g\ :sub:`e`. BF16 elements are widened to FP32
   exactly.
2. S, the pairwise sum of the q\ :sub:`e` over element index. Level 1 forms
   q\ :sub:`2i` + q\ :sub:`2i+1` for i = 0 to D/2 - 1, and level j adds the
   results 2i and 2i + 1 of level j - 1, until one value is left after 6
   levels (FP32) or 7 levels (BF16). Each add is rounded.
3. G = S x 2\ :sup:`-6` (FP32) or S x 2\ :sup:`-7` (BF16), exact unless the
   result is subnormal.
4. m = m + G, which is written back to the state word.
5. s = sqrt(m), then d = s + eps, then k = lr / d.
6. p\ :sub:`e` = -(k x g\ :sub:`e`), the product rounded to FP32 and then
   negated. For a BF16 table, p\ :sub:`e` is then rounded once more, to BF16.

The engine forwards the update with payload p, and the row server adds it to
the row in the row's format. lr and eps are the values of ``LR`` and ``EPS``
for the update (section Settings under traffic). The BF16 payload is rounded
twice, as a NumPy float32 multiply followed by an ml-dtypes cast is.

Subnormal inputs and results are kept, never flushed, and a result whose
rounded magnitude exceeds the largest finite value is an infinity. Special
operands follow IEEE 754: the square root of a value below zero is NaN, the
square root of -0.0 is -0.0, a nonzero value divided by zero is an infinity,
and 0 / 0, infinity / infinity and the sum of opposite infinities are NaN.
Every NaN result of every step is the canonical quiet NaN, ``0x7FC00000`` in
FP32 and ``0x7FC0`` in BF16, so a NaN payload element is ``0x7FC00000`` and
not its negation. A NaN or infinity in m is written back like any other value
and stays until software rewrites the word. A NaN gradient element therefore
makes m NaN, and an infinite m gives k = +0.0 for a finite lr.

A NumPy float32 model that performs these steps, with the pairwise sum
written out level by level and every NaN mapped to the canonical one after
each step, is bit exact. NumPy's own ``sum`` adds in another order and is not.

Host side
---------

Requests and credits
~~~~~~~~~~~~~~~~~~~~

The host keeps a request credit count and a payload credit count for the
engine's tenant, 16 and 8 after reset, and may present a request only while it
holds a request credit, spending one. The engine takes a request into its
intake queue in a cycle in which ``host_req_valid_i`` and
``host_req_ready_o`` are both high. It returns the credit with a one-cycle
pulse on ``host_req_credit_o`` when it admits the request (section Order), at
the earliest three cycles after the cycle in which the request was presented.

A request is refused, gets no response and is logged in these cases:

* its tenant is not the one in ``TENANT`` (``REQ_TENANT``),
* the intake queue holds 16 requests (``NO_CREDIT``).

A request presented in the first cycle after reset is taken like any other,
as the cache takes it. Its payload follows on the payload port from the
second cycle, because ``host_pay_tready_o`` is still low in the first.

The intake queue is counted in the cycle after the request is presented. It
holds every request taken before whose credit pulse has not come by that
cycle.

An update must be followed by its payload: four beats on the payload port with
``host_pay_tid_i`` set to the tenant. The n-th payload row of the tenant
belongs to the n-th update of the tenant, and a payload may start before or
after its request is presented. Beats whose ``host_pay_tid_i`` is not the
engine's tenant are dropped and each is logged as ``PAY_TENANT``. The host
spends one payload credit per payload, and the engine returns it on
``host_pay_credit_o`` when it admits the update, in the same cycle as the
update's request credit. A payload row is held from its first beat until its
update is admitted. A payload whose first beat arrives while 8 rows are held
is dropped whole and logged once, at its first beat, as ``NO_PAY_CREDIT``.
The rows are counted in the cycle after the handshake of that first beat. A
row is held there if its first beat was taken before and its payload credit
pulse has not come by that cycle.

The engine keeps one response credit count for each tenant, as the cache
does, because a host can grant credits for a tenant before ``TENANT`` names
it. Each count is zero after reset. A pulse on bit t of
``host_rsp_credit_i`` grants one credit to tenant t, whatever the tenant in
``TENANT``. The engine counts the grant in the cycle after the pulse, and
each count saturates at 255. Each request forwarded downstream and each
response of the engine's own spends one credit of the tenant in ``TENANT``,
and the counts of the other tenants never change but by grants. A ``TENANT``
write clears no count, so after a switch from tenant a to tenant b and back,
tenant a holds the credits it held before, plus any granted meanwhile.

Responses to the host
~~~~~~~~~~~~~~~~~~~~~

Every request taken gets exactly one response on the host response port.
Responses come from the row server and pass unchanged, or are made by the
engine. A response of the row server that no request is owed is dropped
(section Responses from the row server).

The engine passes every beat of the row server's responses that carries its
tenant, with its data, TID, TLAST and TUSER unchanged, at the earliest two
cycles after the beat's handshake on the row response port. It checks
neither tag, opcode nor length. Beats of other tenants are taken and dropped
without a log.

The engine answers an update of an Adagrad table itself, and sends nothing
downstream for it, in two cases:

.. list-table::
   :header-rows: 1

   * - Case
     - Status
     - State word
   * - update of an Adagrad table with its row at or above the state row
       count
     - DECERR. The payload is dropped
     - none used
   * - the update's state word is uncorrectable (section Errors in the
       store)
     - POISON. The payload is dropped
     - left unchanged

An own response is one beat of zero data with ``host_rsp_tid_o`` the tenant,
``host_rsp_tlast_o`` high and TUSER ``{tag, 1, status}``. It leaves after the
last beat of the response to every request forwarded before it and before the
first beat of the response to any later request, because the engine sends no
later request downstream until every earlier forwarded request has had its
response and the own response has been placed behind them. These responses
are rare, and the wait costs nothing in normal traffic.

A POISON or DECERR response from the row server to a forwarded stepped update
is passed upstream unchanged. The row's weights were not changed, but the
state step of the update was taken when it was admitted and stays, so the
row's next update uses the advanced m. The engine counts the response in
``ROW_ERRORS`` and logs it with its tag. A host must not replay such an
update, which is the one difference from the cache as a host sees it. The
engine tells a stepped update's response by its tag: the last request
forwarded with that tag decides, so a host that keeps the tags of its
outstanding requests distinct, as the pooling engine does, gets every such
response counted and no other.

Row side
--------

Requests and payloads
~~~~~~~~~~~~~~~~~~~~~

The engine sends every request that it does not answer itself, in the order
in which the host presented them, at most one a cycle, with the tenant from
``TENANT`` and the table, row, tag and opcode of the host's request.

After reset the engine holds ``ReqCredits`` request credits and
``PayCredits`` payload credits. It presents a request only while it holds a
request credit and an upstream response credit, and an update only while it
also holds a payload credit. Each request spends the first two, and an update
also the payload credit. Every cycle in which ``row_req_credit_i`` or
``row_pay_credit_i`` is high at the engine's tenant returns one credit. A
pulse that finds its count at the start value returns a credit that was never
spent, which is an error of the row server. The engine does not count it and
logs it as ``CREDIT_SURPLUS``, also when a credit of the same kind is spent in
that cycle, so its counts never rise above their start values. A request
credit surplus and a payload credit surplus in one cycle are one event. The
engine counts a pulse in the cycle after it is on the port, and the pulse is
a surplus when no credit of its kind is spent and unreturned at the start of
that cycle.

The engine grants one response credit for every request it sends, as a pulse
on ``row_rsp_credit_o`` in the cycle after the request's handshake. The
credits it has granted and that no response has spent never exceed the
credits it has received upstream.

Every update sent is followed by its payload: four beats with
``row_pay_tid_o`` set to the tenant and ``row_pay_tlast_o`` on the fourth.
Payloads leave in the order of the update requests. Beat 0 of a payload
leaves no earlier than the cycle after its request is accepted, the beats of
one payload leave in order, and ``row_pay_tvalid_o`` and the beat stay
unchanged until ``row_pay_tready_i`` is high. A stepped update carries p, a
raw update the host's payload unchanged.

Responses from the row server
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine owes a response for each request it has sent. A response is the
run of beats of the engine's tenant up to and including a beat with
``row_rsp_tlast_i`` high. Its beats leave the row response slice in order,
each one cycle after its handshake on the row response port or later while
beats ahead of it wait for the host response path. A request is owed from
the first cycle in which it is presented on the row request port.

A response whose first beat leaves the slice while a response is owed is
passed upstream and settles one owed response at its last beat. A response
whose first beat leaves the slice while none is owed is a stray. No upstream
response credit pays for it, so every beat of it is dropped, and it is
logged once as ``RSP_STRAY`` with the tag of its last beat. A stray settles
nothing, also when a request is presented on the row request port while its
later beats leave, so that request stays owed.

A response that leaves the slice in the first cycle in which a request is
presented, with no other response owed, settles that request. It is passed
upstream, and it counts as a response to a stepped update by that request's
kind, whatever its tag. The row server's own response to that request is
then a stray.

Order
-----

The engine admits the requests in the order in which the host presented them,
one a cycle at most and one update in four cycles at most, while
``CTRL.enable`` is set. A lookup is admitted as soon as it is at the head of
the intake queue and the flight queue has room. An update also waits for its
whole payload, for a place in the pipeline and, if its table is an Adagrad
table, for the end of a fence. Admission returns the credits. The state step
of a stepped update is taken in admission order, so updates of one state word
use m in acceptance order.

Requests leave on the row request port in admission order, and a lookup never
overtakes an earlier request. The row server therefore sees the host's
acceptance order, and the cache's rule that a lookup returns every earlier
update of its row carries through the engine.

Settings under traffic
~~~~~~~~~~~~~~~~~~~~~~

A request uses the values of ``LR``, ``EPS``, ``CTRL.enable`` and the table
registers in force when it is admitted. A write takes effect at the end of
its wait cycle. A request whose credit pulse on ``host_req_credit_o`` comes
after the access cycle of the write uses the written value, and one whose
pulse comes in or before the access cycle uses the old value. The n-th pulse
belongs to the n-th request taken.

State store
-----------

Initialising and saving
~~~~~~~~~~~~~~~~~~~~~~~

Software initialises and saves the state through ``STATE_CMD``:

.. list-table::
   :header-rows: 1

   * - Op
     - Name
     - Action
   * - 1
     - ``INIT``
     - writes ``STATE_INIT`` to every word of the region of the table in
       ``STATE_CMD.table``, as the table registers hold it in the wait cycle
   * - 2
     - ``READ``
     - reads the word at ``STATE_ADDR`` into ``STATE_RDATA``, with the
       ``corrected`` and ``uncorrectable`` bits of ``STATE_STATUS``
   * - 3
     - ``WRITE``
     - writes ``STATE_WDATA`` to the word at ``STATE_ADDR``

``STATE_STATUS.busy`` is set from the access cycle of the command until it
ends, and the end sets ``IRQ_STATUS[1]``. An ``INIT`` of n words ends at most
n + 40 cycles after its access cycle, a ``WRITE`` at most 41 cycles after and
a ``READ`` at most 8 cycles after. A read returns the corrected value. When
``uncorrectable`` is set the value must not be used. A read neither corrects
the word in the store nor counts in ``ECC_CORRECTED``.

Fences
~~~~~~

``INIT`` and ``WRITE`` are fences. From the access cycle of the command no
update of an Adagrad table is admitted. The updates admitted before it take
their state steps, the command then writes the store alone, and admission
resumes in the cycle after the command ends. Lookups and raw updates are
admitted and forwarded during the fence, up to the first update of an
Adagrad table, which waits at the head of the intake queue with every request
behind it. ``STATUS.fence`` is set while admission of such updates is
stopped.

An update of an Adagrad table whose payload credit pulse came in or before
the access cycle of the command used the state before the command. Every
other one uses the state the command wrote, so the first update after an
``INIT`` of its table starts from ``STATE_INIT``.

A ``READ`` is no fence. It takes the store at a time when no update is
using it, and returns the word's value after the state steps of some of the
updates admitted before it, all of them admitted earlier than any that it
does not include.

Errors in the store
~~~~~~~~~~~~~~~~~~~

Each word has 7 SECDED check bits over its 32 data bits. A stepped update
that reads a word with one bit in error uses the corrected value, writes its
new m with fresh check bits and adds one to ``ECC_CORRECTED``. A stepped
update that reads an uncorrectable word is answered POISON, writes nothing
and logs ``STATE_POISON``. Poison travels with the value from one update to
the next, so every later update of that word is answered POISON and logs
``STATE_POISON`` too, however closely it follows, until an ``INIT`` or a
``WRITE`` rewrites the word. Each such update is one event, so the count
depends on the updates and not on their spacing.

A poisoned word that is updated often makes every update of it wait for the
responses of all earlier requests (section Responses to the host), so rewrite
it soon.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two stepped updates of one row, or of two rows that share a state
       word, at any spacing
     - the later one uses the m written by the earlier one. Both payloads
       are forwarded in acceptance order, and the row server applies them in
       that order
   * - A lookup of a row after an update of it
     - the lookup is sent after the update and returns the row with the
       update applied, as the row server defines it
   * - An update of a row after a lookup of it
     - the lookup returns the row without the update
   * - A lookup or update of a row after an update that the engine answers
     - the engine's response leaves first. The later request is sent
       downstream after it
   * - Responses of the row server out of request order
     - order free. They pass upstream in the order the row server sends
       them, as the cache's own responses would
   * - An own response and a stray from the row server, at one time
     - the stray is dropped, and the own response leaves as it would
       without it
   * - An update of an Adagrad table during a fence
     - waits, and uses the state written by the command (section Fences)
   * - An ``INIT`` or ``WRITE`` while another command is busy
     - refused with ``PSLVERR``, not logged
   * - A ``READ`` of a word while updates of it are admitted
     - returns the value after some prefix of them (section Fences)
   * - A write of ``LR``, ``EPS`` or a table register under traffic
     - applies to the requests admitted after it (section Settings under
       traffic)
   * - A change of ``TABLE_CTRL.adagrad`` under traffic
     - each update is stepped, answered or passed raw by the settings when it
       is admitted. Initialise the region before setting the bit
   * - A ``TENANT`` write while the engine is not idle
     - refused with ``PSLVERR`` and logged as ``TENANT``. Traffic goes on
       with the old tenant
   * - A ``TENANT`` write while the engine is idle
     - taken at the end of the wait cycle. Stop the host before writing. A
       request that reaches the engine in the wait cycle is checked against
       the old tenant and sent with the new one
   * - ``CTRL.enable`` cleared under traffic
     - requests are still taken into the intake queue, but none is admitted
       after the access cycle. Requests admitted earlier are completed
   * - A credit pulse in the cycle in which a credit is spent
     - both are counted, unless the pulse is a surplus (section Requests and
       payloads)
   * - A counter, ``ECC_CORRECTED`` or the error log cleared in the cycle of
       an event on it
     - the clear takes effect first and the event is still counted or logged
   * - ``IRQ_STATUS`` written in the cycle of an event
     - the bit set by the event stays set

Flow control
------------

Nothing is dropped on backpressure. Each port stops as follows.

.. list-table::
   :header-rows: 1

   * - Port
     - Stops when
   * - host request
     - never. The host's credits keep the intake queue from overflowing
   * - host payload
     - never, after the first cycle after reset. The host's credits keep the
       buffer from overflowing
   * - request at the head of the intake queue
     - ``CTRL.enable`` is clear or the flight queue is full. An update also
       waits for its payload, a pipeline place and the end of a fence
   * - row request
     - no downstream request credit, no upstream response credit, or
       ``row_req_ready_i`` low. An update also waits for a payload credit and
       its first payload beat. Every request waits behind an own response
       until the responses to all earlier requests have come back
   * - row payload
     - ``row_pay_tready_i`` is low
   * - host response
     - ``host_rsp_tready_i`` is low. This fills the response path and then
       lowers ``row_rsp_tready_o``
   * - row response
     - the response path toward the host is full

Every response, forwarded or the engine's own, is paid from one upstream
response credit, so the engine never sends a response that the host has no
room for. A host that grants one credit with each request, as the pooling
engine does, has granted the credit of an answered update before the engine
needs it.

Registered boundary
-------------------

Every input port is captured in a register before any logic, and every
output port but ``host_req_ready_o`` is driven from a register.
``host_req_ready_o`` is ``rst_ni``, which the integrator releases from a
synchronizer register, so that it is high in the first cycle after reset.
``row_req_ready_i``, ``row_pay_tready_i`` and ``host_rsp_tready_i`` drive
only register slices, credit flops and counter event flops.

.. list-table:: Cycles added at the ports
   :header-rows: 1

   * - Ports
     - Register
     - Cycles added
   * - host request, host payload, ``host_rsp_credit_i``,
       ``row_req_credit_i``, ``row_pay_credit_i``
     - input register
     - 1
   * - row request, row payload, host response
     - two-entry register slice
     - 1
   * - row response
     - two-entry register slice, whose ready is ``row_rsp_tready_o``
     - 1
   * - credit outputs and ``host_req_ready_o``, ``host_pay_tready_o``
     - output register
     - 0
   * - APB and ``irq_o``
     - the register file (section Register map)
     - none

Every cycle count in this page includes them. A lookup presented in cycle P
with nothing ahead of it and every credit held is on the row request port in
P + 5.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - Update of an Adagrad table with its row at or above the state row
       count
     - not forwarded, payload dropped, own response DECERR, logged as
       ``STATE_RANGE``
   * - Uncorrectable state word, or a poisoned value taken from the update
       before
     - not forwarded, payload dropped, own response POISON, word unchanged,
       logged as ``STATE_POISON``
   * - Correctable state word
     - corrected value used and written back, ``ECC_CORRECTED`` incremented
   * - Request of another tenant, or request with the intake queue full
     - refused, logged as ``REQ_TENANT`` or ``NO_CREDIT``
   * - Payload beat of another tenant
     - dropped, logged as ``PAY_TENANT``
   * - Payload whose first beat arrives while 8 rows are held
     - dropped whole, logged as ``NO_PAY_CREDIT``
   * - Response from the row server while none is owed
     - dropped whole, not passed upstream, logged as ``RSP_STRAY``
   * - Response POISON, DECERR or status 3 from the row server to a
       forwarded stepped update
     - passed upstream, state step kept, counted in ``ROW_ERRORS``, logged
       as ``ROW_POISON`` or ``ROW_DECERR`` (status 3 as DECERR)
   * - Response of another tenant from the row server
     - dropped, not logged
   * - ``TENANT`` write with all strobes set, while not idle or with bits
       2:0 at or above ``NumTenants``
     - refused with ``PSLVERR``, no effect, logged as ``TENANT``
   * - Table region write that would end past the store, a ``STATE_CMD``
       while busy, with op 0, or with ``STATE_ADDR`` at or above
       ``StateRows`` for ``READ`` or ``WRITE``
     - refused with ``PSLVERR``, no effect, not logged
   * - Any write with strobes other than ``4'hF``, or to a read-only
       register
     - refused with ``PSLVERR``, no effect, not logged
   * - Request or payload credit returned on the row side while its count
       is at its start value
     - not counted, logged as ``CREDIT_SURPLUS``

Every error event adds one to ``ERR_COUNT`` and sets ``IRQ_STATUS[0]``.

Error log
~~~~~~~~~

The log keeps the first error event after a clear: its code, tag and table in
``ERR_STATUS`` and its row in ``ERR_ROW``. Fields that the table below does
not name for the event read zero. An event that finds the log holding an
error sets ``overflow``. When several events occur in one cycle, the one of
highest priority is logged and the others set ``overflow``. ``ERR_CLEAR``
zeroes the log and ``ERR_COUNT``. An event is in the log, ``ERR_COUNT``,
``IRQ_STATUS`` and ``irq_o`` at most three cycles after the cycle in which
the engine sees it: the request or beat reaching its input register, the
admission or state step of the update, or the response's last beat leaving
the row response slice, toward the host or dropped. That last step waits
while the host response path is full.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Priority in one cycle
     - Fields
     - Event
   * - 1
     - ``STATE_POISON``
     - 4
     - tag, table, row
     - update answered POISON for its state word
   * - 2
     - ``STATE_RANGE``
     - 3
     - tag, table, row
     - update answered DECERR for its row
   * - 3
     - ``ROW_POISON``
     - 5
     - tag
     - POISON from the row server to a stepped update
   * - 4
     - ``ROW_DECERR``
     - 5
     - tag
     - DECERR or status 3 from the row server to a stepped update
   * - 5
     - ``RSP_STRAY``
     - 5
     - tag
     - response from the row server while none is owed
   * - 6
     - ``NO_CREDIT``
     - 1 (highest)
     - tag, table, row
     - request refused for a full intake queue
   * - 7
     - ``NO_PAY_CREDIT``
     - 2
     - none
     - payload without a credit
   * - 8
     - ``REQ_TENANT``
     - 1
     - tag, table, row
     - request of another tenant
   * - 9
     - ``PAY_TENANT``
     - 2
     - none
     - payload beat of another tenant
   * - 10
     - ``TENANT``
     - 6
     - none
     - ``TENANT`` write refused
   * - 11
     - ``CREDIT_SURPLUS``
     - 7 (lowest)
     - none
     - request or payload credit returned by the row server beyond those
       spent

At most one event of each priority occurs in a cycle.

Reset
-----

The engine, its host and its row server share one reset. The credit counts on
both sides, the pairing of payload rows with updates and the responses owed
are state split between them, and no reset of one side alone can restore
them. A reset of the engine alone is not supported.

While ``rst_ni`` is low every valid, ready and credit output, ``pready_o``
included, and ``irq_o`` are low, and every input is ignored. An APB access
under way is dropped. A reset in mid-traffic drops every request, payload,
update, response and command held.

The contents of the state store are unknown after every reset, at power-up
and in mid-traffic alike. A reset can fall between an update's state write
and its payload reaching the row server, and the row server loses its own
dirty rows, so no state left in the store can be trusted to match the
weights. A word may read as any value or as uncorrectable. After every reset
software must write every word it will use with ``INIT`` or ``WRITE``, or
restore the state and the weights together from one checkpoint, before it
sends updates of Adagrad tables.

After reset:

* the engine holds ``ReqCredits`` request credits and ``PayCredits`` payload
  credits downstream and no upstream response credit of any tenant, and the
  host holds 16 request and 8 payload credits,
* every queue and the pipeline are empty, and no response is owed,
* every register holds its reset value, so ``CTRL.enable`` and every table's
  Adagrad bit are clear.

The first cycle after reset is the cycle that ends at the first rising edge
of ``clk_i`` at which ``rst_ni`` is high. The host request port, the credit
inputs and the APB port take a transfer in that cycle, because the registers
that capture them are out of reset at that edge. The host payload and row
response ports take one from the second cycle, as the cache's payload port
does.

.. list-table:: Access in the first cycle after reset
   :header-rows: 1

   * - Port
     - Outcome
   * - host request
     - taken, because ``host_req_ready_o`` is high. A request of the
       engine's tenant, lookup or update, is served like any other, and the
       payload of an update is the first payload row taken after reset
   * - host payload
     - not taken. ``host_pay_tready_o`` rises in the second cycle
   * - row response
     - not taken. ``row_rsp_tready_o`` rises in the second cycle, and a row
       server reset at the same time has nothing to send
   * - credit inputs
     - counted. A pulse of ``row_req_credit_i`` or ``row_pay_credit_i`` at
       the engine's tenant is a surplus, logged as ``CREDIT_SURPLUS``,
       because the row server is reset with the engine
   * - APB
     - a setup cycle is served as usual

Register map
------------

Every register is 32 bits. An access takes three cycles: the setup cycle, a
wait cycle with ``pready_o`` low, and the access cycle with ``pready_o``
high. Read data, ``PSLVERR`` and the checks of a write are decided in the
wait cycle from the state in that cycle, and a write takes effect at the end
of the wait cycle. Reads never get ``PSLVERR``. Unlisted offsets read zero and
ignore writes with all strobes set without ``PSLVERR``. Write-only registers
read zero. A WC register is cleared by a write of any value with all strobes
set, which gets no ``PSLVERR``, as the counters are.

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
     - 0x425A4144
     - engine identifier
   * - 0x004
     - ``CONFIG``
     - RO
     - build: 0x12081080 at full size, 0x0A081040 at layout size
     - [7:4] ``NumTenants``, [15:8] ``ReqCredits``, [19:16] ``PayCredits``,
       [28:24] log2 ``StateRows``
   * - 0x008
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] error event, [1] state command ended
   * - 0x00C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [1:0] enables for the bits above
   * - 0x010
     - ``CTRL``
     - RW
     - 0
     - [0] enable. Requests are admitted only while it is set
   * - 0x014
     - ``TENANT``
     - RW, refused unless idle
     - 0
     - [2:0] the tenant served on both sides. Bits 31:3 are ignored
   * - 0x018
     - ``STATUS``
     - RO
     - 0x00081001 at the default credits
     - [0] idle, [1] fence, [15:8] downstream request credits held, [19:16]
       downstream payload credits held, [31:24] upstream response credits
       held by the tenant in ``TENANT``
   * - 0x020
     - ``LR``
     - RW
     - 0
     - FP32 learning rate
   * - 0x024
     - ``EPS``
     - RW
     - 0
     - FP32 epsilon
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
     - ``ERR_COUNT``
     - RO
     - 0
     - error events since the last clear, saturating
   * - 0x03C
     - ``ERR_CLEAR``
     - WO
     - 0
     - any write clears the log and ``ERR_COUNT``
   * - 0x040
     - ``STATE_CMD``
     - WO, refused while busy
     - 0
     - [1:0] op (1 ``INIT``, 2 ``READ``, 3 ``WRITE``), [13:8] table for
       ``INIT``
   * - 0x044
     - ``STATE_ADDR``
     - RW
     - 0
     - [17:0] word for ``READ`` and ``WRITE``. Bits 31:18 are ignored
   * - 0x048
     - ``STATE_WDATA``
     - RW
     - 0
     - value for ``WRITE``
   * - 0x04C
     - ``STATE_RDATA``
     - RO
     - 0
     - value of the last ``READ``
   * - 0x050
     - ``STATE_STATUS``
     - RO
     - 0
     - [0] busy, [1] last ``READ`` corrected, [2] last ``READ``
       uncorrectable
   * - 0x054
     - ``STATE_INIT``
     - RW
     - 0
     - FP32 value for ``INIT``
   * - 0x058
     - ``ECC_CORRECTED``
     - WC
     - 0
     - corrected words used by updates, saturating

The engine is idle when it holds no request in the intake queue and no
payload beat, holds no admitted request, holds every downstream request and
payload credit, is owed no response by the row server, is not part way
through dropping a stray and has no own response waiting. ``STATUS.idle`` reads that state, and a ``TENANT`` write is
refused unless the engine is idle in its wait cycle. To change the tenant,
stop the host, wait for ``STATUS.idle``, write ``TENANT``, and restart the
host for the new tenant.

Table registers
~~~~~~~~~~~~~~~

Table n's registers are at 0x400 + 0x10 x n.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Reset
     - Fields
   * - 0x0
     - ``TABLE_CTRL``
     - 0
     - [0] adagrad, [1] format (0 FP32, 1 BF16)
   * - 0x4
     - ``TABLE_STATE_BASE``
     - 0
     - [17:0] first word of the state region
   * - 0x8
     - ``TABLE_STATE_ROWS``
     - 0
     - [18:0] state row count

Bits above each field are ignored. A write of ``TABLE_STATE_BASE`` or
``TABLE_STATE_ROWS`` is refused with ``PSLVERR`` when the new value and the
other register's present value give base + rows above ``StateRows``. To move
a region, write its row count to 0 first.

Counters
~~~~~~~~

Each counter is 32 bits, wraps, and is cleared by a write of any value.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x080
     - ``LOOKUPS``
     - lookups accepted on the row request port
   * - 0x084
     - ``UPDATES``
     - stepped updates accepted on the row request port
   * - 0x088
     - ``RAW_UPDATES``
     - raw updates accepted on the row request port
   * - 0x08C
     - ``OWN_RSPS``
     - responses made by the engine
   * - 0x090
     - ``ROW_ERRORS``
     - POISON, DECERR or status 3 responses of the row server to stepped
       updates
   * - 0x094
     - ``STALLS``
     - cycles in which the request at the head of the intake queue waited
       for the flight queue, its payload, a pipeline place or the end of a
       fence

Waits for the engine's own pacing, such as an update that follows another by
less than four cycles, are not counted.

Targets
-------

The targets below hold at the top level at full size, measured against the
row-server model with the cache's credit sizes, a fixed 20-cycle latency and
no backpressure, and a host model at full rate with the cache's credits. The
tests named measure them, and the README gives their figures.

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
     - Test
   * - Row payload cycles that carry a beat, 20,000 stepped updates, FP32 and
       BF16 tables mixed, rows from the fixed-seed Zipf generator
     - at least 95%
     - ``ada_perf_update``
   * - The same with every update naming one row
     - at least 95%
     - ``ada_perf_hot``
   * - Lookup with no request ahead of it in the engine, from its cycle on
       the host request port to the row request port
     - at most 6 cycles
     - ``ada_latency_lookup``
   * - Update with no request ahead of it in the engine and every credit
       held, from the last beat of its payload on the host payload port to
       the row request port
     - at most 128 cycles
     - ``ada_latency_update``
   * - Update, from its payload credit pulse to the row request port, over
       the run of ``ada_perf_update``
     - at most 152 cycles (a row held for at most 150)
     - ``ada_perf_update``
