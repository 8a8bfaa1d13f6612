Gradient accumulator
====================

The gradient accumulator (``bzt_gradacc``) adds one 512-bit gradient beat to
one 512-bit row beat every cycle and returns the rounded sum three cycles
later. A beat holds 16 FP32 elements or 32 BF16 elements, chosen per beat by
its ``format`` field. Each 32-bit lane has an FP32 adder, which also adds the
low BF16 element of the lane, and a BF16 adder for the high element. The unit
is built in the training variant only.

Beats come from two sources. Dataarr sends the beats of update hits and always
has the cycle. Mshr sends the beats of updates replayed from a fill buffer and
waits while dataarr uses the cycle. Every result leaves with its source, beat
index, MSHR id, response row id and poison flag, so the consumer can route it
without state of its own.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - ``logic``
     - clock
   * - ``rst_ni``
     - in
     - ``logic``
     - active-low asynchronous reset
   * - ``da_i``
     - in
     - ``acc_in_t``
     - beat from dataarr. Taken in every cycle in which ``valid`` is set
   * - ``mshr_i``
     - in
     - ``acc_in_t``
     - beat from mshr. Taken in a cycle in which ``valid`` and
       ``mshr_ready_o`` are both high. ``forward`` must be 0
   * - ``mshr_ready_o``
     - out
     - ``logic``
     - high when ``da_i.valid`` is low, except during reset and in the first
       cycle after it. Combinational from ``da_i.valid``
   * - ``acc_o``
     - out
     - ``acc_out_t``
     - result, registered. ``valid`` is high exactly ``AccLatency`` (3)
       cycles after the cycle in which the beat was taken

The ``src`` field of ``acc_o`` names the port that the beat was taken from.
The ``src`` field of an input must match its port. ``beat``, ``mshr_id``,
``rid`` and ``poison`` are returned as they came in, except that forwarding
can set ``poison`` as described below. A new beat can be taken in every cycle.

Arithmetic
----------

Element i of a beat is bits ``32i+31:32i`` in FP32 and bits ``16i+15:16i`` in
BF16, so element 0 is in the low bits. Each element of the result is the row
element plus the gradient element, rounded to nearest with ties to even in
the beat's format. BF16 sums are rounded once, directly from the exact sum.

Subnormal operands are used as they are, and subnormal results are returned,
never flushed to zero. A sum whose rounded magnitude exceeds the largest
finite value becomes infinity of the sum's sign, as IEEE 754 rounding to
nearest requires.

.. list-table:: Special results
   :header-rows: 1

   * - Operands
     - Result
   * - either operand NaN, quiet or signalling
     - canonical quiet NaN (``0x7FC00000`` in FP32, ``0x7FC0`` in BF16)
   * - +inf and -inf
     - canonical quiet NaN
   * - inf and a finite value, or two infinities of one sign
     - that infinity
   * - -0 and -0
     - -0
   * - x and -x, for any finite x including zero
     - +0
   * - -0 and a nonzero finite x
     - x

Forwarding
----------

Two updates to one row in consecutive slots cannot both read the bank,
because the second read would miss the first write. Dataarr therefore sends
the beats of the second update with ``forward`` set, and the accumulator
takes the row operand from its own earlier result.

The accumulator keeps, for each of the four beat indices, the data and poison
flag of the last dataarr result that has left on ``acc_o``. A beat with
``forward`` set uses that stored data as its row operand and ignores
``row``. The stored result must have left on ``acc_o`` in an earlier cycle,
so a forwarded beat must be taken at least four cycles after the dataarr beat
of the same index whose result it uses. In the normal case the second update's
beat follows the first update's beat of the same index by exactly four
cycles. Results of mshr beats are never stored.

The stored poison flag travels with the forwarded data. The result of a beat
has

``poison = in.poison | (in.forward & stored poison of that beat index)``

so an update applied on top of a poisoned result is reported poisoned, and a
chain of updates stays poisoned from its first poisoned link onwards. The
stored entries are cleared by reset, and a forwarded beat is allowed only
after a dataarr result of its index has left since reset.

Assertions
----------

The unit asserts that ``forward`` is never set on the mshr port, that a
forwarded beat has a stored result and no dataarr beat of its index still in
the pipeline, that mshr is never taken in a cycle in which ``da_i.valid`` is
high, that every result appears exactly ``AccLatency`` cycles after its beat
was taken, that valid inputs and outputs carry no unknown bits, and that the
``src`` field of each input matches its port.
