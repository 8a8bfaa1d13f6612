Interface specification
=======================

Bizerte-ERC caches 256-byte embedding rows between the pooling engines of a
training accelerator and HBM. You send it lookups and updates of rows named by
tenant, table and row index, and it returns each row, or acknowledges each
update, on a response stream. Rows that miss are read from HBM over a 512-bit
AXI4 port, and dirty rows are written back over the same port. Software
configures tables and tenants through an APB4 register file.

Two tops are built from one core:

* ``bzt_train_top`` has lookups and updates, the payload port, in-place
  accumulation and the AXI write channels.
* ``bzt_infer_top`` is read-only. It has no opcode or payload port, and no
  AW, W or B channel.

Everything in this page is seen at the ports and registers. All ports are
synchronous to ``clk_i``.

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
     - tenants, each with its own queues, credits and quotas
   * - ``NumSets``
     - 256
     - 32
     - sets of 16 ways
   * - ``NumMshrs``
     - 64
     - 16
     - misses outstanding, and read IDs in use
   * - ``NumRespRows``
     - 64
     - 16
     - response rows shared by all tenants
   * - ``NumTrackers``
     - 64
     - 16
     - writes outstanding, and write IDs in use (training only)

Widths of ids on the ports stay at their full-size values in every build.
Fixed sizes: 64 tables, 16 ways, 16 requests queued per tenant, 8 payload
rows per tenant, 16 write-back entries.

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
     - active-low reset. It asserts asynchronously and must be released
       synchronously to ``clk_i`` by the integrator

Request
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``req_valid_i``
     - in
     - 1
     - a request is presented this cycle. There is no ready
   * - ``req_tenant_i``
     - in
     - 3
     - tenant
   * - ``req_table_i``
     - in
     - 6
     - table
   * - ``req_row_i``
     - in
     - 28
     - row index in the table
   * - ``req_tag_i``
     - in
     - 7
     - returned with the response
   * - ``req_opcode_i``
     - in
     - 1
     - 0 lookup, 1 update (training top only)
   * - ``req_credit_o``
     - out
     - ``NumTenants``
     - one pulse returns one request credit to that tenant

Payload (training top only)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``pay_tvalid_i``
     - in
     - 1
     - AXI4-Stream valid
   * - ``pay_tready_o``
     - out
     - 1
     - low during reset and in the first cycle after it, high from then on
   * - ``pay_tdata_i``
     - in
     - 512
     - gradient beat, element 0 in the low bits
   * - ``pay_tid_i``
     - in
     - 3
     - tenant
   * - ``pay_tlast_i``
     - in
     - 1
     - high on the fourth beat of a row and only there
   * - ``pay_credit_o``
     - out
     - ``NumTenants``
     - one pulse returns one payload credit (one row) to that tenant

Response
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``rsp_tvalid_o``
     - out
     - 1
     - AXI4-Stream valid
   * - ``rsp_tready_i``
     - in
     - 1
     - AXI4-Stream ready, may be low at any time
   * - ``rsp_tdata_o``
     - out
     - 512
     - row beat. Zero for update acknowledgements and error responses
   * - ``rsp_tid_o``
     - out
     - 3
     - tenant
   * - ``rsp_tlast_o``
     - out
     - 1
     - last beat of the response
   * - ``rsp_tuser_o``
     - out
     - 10
     - ``{tag[6:0], opcode, status[1:0]}``. Tag and opcode are valid on every
       beat, status on the last beat only
   * - ``rsp_credit_i``
     - in
     - ``NumTenants``
     - one pulse grants that tenant one response credit

Memory (AXI4 manager)
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Channel
     - Ports
     - Notes
   * - AR
     - ``m_axi_arvalid_o``, ``m_axi_arready_i``, ``m_axi_arid_o[5:0]``,
       ``m_axi_araddr_o[39:0]``, ``m_axi_arlen_o[7:0]``, ``m_axi_arsize_o[2:0]``,
       ``m_axi_arburst_o[1:0]``, ``m_axi_arcache_o[3:0]``, ``m_axi_arprot_o[2:0]``
     - ID is the MSHR number
   * - R
     - ``m_axi_rvalid_i``, ``m_axi_rready_o``, ``m_axi_rid_i[5:0]``,
       ``m_axi_rdata_i[511:0]``, ``m_axi_rresp_i[1:0]``, ``m_axi_rlast_i``
     - ``m_axi_rready_o`` comes from a register. It is low during reset and
       in the first cycle after it, and high from then on
   * - AW
     - ``m_axi_awvalid_o``, ``m_axi_awready_i``, ``m_axi_awid_o[5:0]``,
       ``m_axi_awaddr_o[39:0]``, ``m_axi_awlen_o[7:0]``, ``m_axi_awsize_o[2:0]``,
       ``m_axi_awburst_o[1:0]``, ``m_axi_awcache_o[3:0]``, ``m_axi_awprot_o[2:0]``
     - training only. ID is the tracker entry
   * - W
     - ``m_axi_wvalid_o``, ``m_axi_wready_i``, ``m_axi_wdata_o[511:0]``,
       ``m_axi_wstrb_o[63:0]``, ``m_axi_wlast_o``
     - training only. Strobes are all ones
   * - B
     - ``m_axi_bvalid_i``, ``m_axi_bready_o``, ``m_axi_bid_i[5:0]``,
       ``m_axi_bresp_i[1:0]``
     - training only. ``m_axi_bready_o`` behaves as ``m_axi_rready_o``

Every burst moves one row: address ``base + row x 256`` modulo 2\ :sup:`40`,
length 3 (four beats), size 6 (64 bytes), burst INCR, cache ``4'b0011``, prot
``3'b000``. A row never crosses a 4 KiB boundary because bases are 256-byte
aligned. Reads and writes may be reordered by the memory, and read data of
different IDs may interleave. Beats of one read ID arrive in order. The rules
for issue on this port are given under Memory port below.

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
     - ``pready_o`` is low in the first cycle of the access phase and high
       in the second, so every access takes three cycles
   * - ``irq_o``
     - out
     - 1
     - level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` not zero

Port registers
~~~~~~~~~~~~~~

Every port but the clock, the reset and the register port starts or ends at
a register of the block, so no port path meets the block's internal logic.
Inputs are registered before any use, and outputs come straight from
registers. Where a ready meets a valid, a two-entry register slice keeps one
transfer a cycle. The table gives the cycles that these registers add
between a port and the block's logic. Every timing rule on this page counts
them.

.. list-table::
   :header-rows: 1

   * - Ports
     - Register
     - Cycles added
   * - ``req_valid_i``, ``req_tenant_i``, ``req_table_i``, ``req_row_i``,
       ``req_tag_i``, ``req_opcode_i``
     - input register
     - 1
   * - ``req_credit_o``, ``pay_credit_o``, ``pay_tready_o``
     - output register of the credit return and of the payload ready
     - 0
   * - ``pay_tvalid_i``, ``pay_tdata_i``, ``pay_tid_i``, ``pay_tlast_i``
     - input register, which takes a beat only while ``pay_tready_o`` is high
     - 1
   * - ``rsp_tvalid_o``, ``rsp_tready_i``, ``rsp_tdata_o``, ``rsp_tid_o``,
       ``rsp_tlast_o``, ``rsp_tuser_o``
     - register slice
     - 1
   * - ``rsp_credit_i``
     - input register
     - 1
   * - AR
     - register slice
     - 1
   * - R
     - input register, and ``m_axi_rready_o`` from a register
     - 1
   * - AW, W
     - one register slice each (training only)
     - 1 each
   * - B
     - input register, and ``m_axi_bready_o`` from a register (training only)
     - 1
   * - APB and ``irq_o``
     - not part of the port registers. Their timing is that of the register
       file (section Register map)
     - none

A register slice holds up to two transfers. With its ready input high it
passes one transfer a cycle, one cycle after the block offers it. While the
ready input is low it holds the transfer on the port stable and takes one
more from the block. The credit pulses leave from registers, and the issue
that they report follows the request register, so the earliest request
credit comes three cycles after its request (section Request and credits).
A payload, R or B beat is taken only in a cycle in which the port's ready is
high.

Request and credits
-------------------

The host keeps a request credit count and a payload credit count per tenant.
After reset it holds, for every tenant, as many request credits as the
tenant's queue holds requests and as many payload credits as the tenant has
payload rows. It may present a request for a tenant only while it holds one
of that tenant's request credits, and it spends one with the request. The
block returns the credit with a one-cycle pulse on ``req_credit_o`` when the
request issues. The pulse comes at the earliest three cycles after the cycle
in which the request was presented. Several tenants' bits may pulse in one
cycle, and each pulse returns exactly one credit.

The block accepts a request into its tenant's queue in the cycle after the
request was presented. A request presented for a tenant whose queue is full
is not accepted. It gets no response and is logged as ``NO_CREDIT``. The same
holds for a tenant number at or above ``NumTenants``.

An update must be followed by its payload: four beats on the payload port with
``pay_tid_i`` set to its tenant and ``pay_tlast_i`` on the fourth. Each tenant's
payloads come in the order of that tenant's update requests. A payload may
start before or after its request is presented, and payloads of different
tenants may interleave beat by beat. The block finds the rows by counting
beats per tenant. It does not use ``pay_tlast_i``, which is checked only by
assertions in simulation.

The host spends one payload credit per payload and may start a payload only
while it holds one. The credit returns with a pulse on ``pay_credit_o`` when
the update issues, in the same cycle as the update's request credit. A payload
row is held from the payload's first beat until its update issues. A payload
whose first beat arrives while all of its tenant's payload rows are held is
dropped whole, all four beats, and logged once, at its first beat, as
``NO_PAY_CREDIT``. Every beat with ``pay_tid_i`` at or above ``NumTenants`` is
dropped and logged.

An update does not issue until its whole payload has arrived, which the block
sees 2 to 4 cycles after the last beat. An update whose payload never arrives
stalls only its own tenant.

Response credits start at zero for every tenant after reset. A pulse on
``rsp_credit_i[t]`` grants tenant t one response credit. The block counts the
grant in the cycle after the pulse, and the count saturates at 255. A response
of tenant t starts only while t holds a counted credit. The credit is spent
when the block starts the response, at least two cycles before its first beat
appears on the port. A grant pulsed in the cycle before a response starts is
counted in the cycle of the start and after the spend, so it leaves the count
unchanged, also at 255, and cannot pay for that start. Because the start comes
some cycles before the first beat, a host that keeps more than 255 credits
outstanding cannot tell which of its grants were counted.

Issue
-----

Each tenant's requests issue in acceptance order from the head of its queue.
The block issues at most one request every four cycles. A queue head is
eligible to issue when all of the following hold:

* it is a lookup, or an update whose payload has arrived,
* the tenant can take a response row within its response quota,
* the tenant can reserve an MSHR within its MSHR quota, in case the request
  misses,
* the data array can queue the operations of one more slot. This condition
  is shared by all tenants.

Among eligible tenants the block picks by weighted round robin. Each tenant
has a quantum equal to its weight, and each issue spends one from it. The
pointer moves past each pick. A round ends when no eligible tenant has
quantum left, and every quantum is then reloaded to its weight, so a tenant
that was not eligible loses the rest of its round. While a maintenance
command walks the sets and requests are waiting, the walk gets every third
slot.

``STALLS`` counts the cycles in which a tenant's queue head is valid but not
eligible. A cycle in which an eligible head waits for the next slot or loses
the round robin is not counted.

Responses
---------

Every accepted request gets exactly one response. A lookup response is four
beats with the row in beat order. An update response is one beat with zero
data. A response with status DECERR or POISON has the length of its opcode
and zero data where no good data exists. For a lookup that returns POISON the
data beats carry what was read and must not be used.

.. list-table::
   :header-rows: 1

   * - Status
     - Code
     - Cause
   * - ``OKAY``
     - 0
     - the row was returned, or the update was applied
   * - ``POISON``
     - 1
     - uncorrectable data in the cache, a failed fill, or a poisoned key. An
       update with POISON was not applied
   * - ``DECERR``
     - 2
     - the table is not enabled, the tenant is not the table's owner, or the
       row index is not below the row count. An update with DECERR was not
       applied and its payload was dropped

The status is valid on the last beat only. A lookup hit starts its response
before the SECDED check of the last beat, so the host must hold a row until
its last beat and then use the status of that beat.

Responses of one tenant leave in completion order. For requests to one row
this is acceptance order. Between different rows of one tenant the order is
free. A response is never interleaved with another on the port.

Among tenants, the block starts the next response by round robin over the
tenants that hold a credit and have a completed response waiting. When no
such response waits and the port is free, a lookup hit whose tenant holds a
credit goes to the port as its first beat leaves the data array, before it
has completed. A lookup hit can therefore leave ahead of an earlier-completed
response of another tenant only while that tenant holds no response credit.

Row values and ordering
-----------------------

A row is 64 FP32 or 128 BF16 elements in little-endian order, element 0 in
bits 31:0 (FP32) or 15:0 (BF16) of beat 0. The format is the table's.

The value returned by a lookup is the row's value in HBM when it was first
read into the block, plus every update to that row accepted before the lookup,
applied in acceptance order. Requests to one row always come from its owner
tenant, so acceptance order on one row is that tenant's order. The same order
holds across merges into a pending miss, eviction, write-back and the
forwarding of a row from the write-back buffer.

An update adds each payload element to the row element and rounds the sum to
nearest, ties to even, in the row's format. Subnormal inputs and results are
kept, not flushed. An infinite or NaN element follows IEEE 754 addition: a
NaN result is the canonical quiet NaN (``0x7FC00000`` or ``0x7FC0``), and
the sum of opposite infinities is that NaN.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two requests to one row
     - acceptance order, as above
   * - Requests of two tenants to different rows of one set
     - order free. Each may hit, miss or evict the other's rows within the
       way masks
   * - A lookup of a row while the row is being evicted
     - the value with every earlier update, from the way, the MSHR, the
       write-back buffer or HBM
   * - A request to a row whose write to HBM awaits B
     - the read is held until B. If B carries an error the request gets
       POISON
   * - A request to a row whose write-back has not yet sent its last W beat
     - the row is taken from the write-back buffer and the request is
       answered with it, also when that write later fails on B. Such a B
       poisons the key as any write error does. A beat counts as sent once it
       has left the write-back buffer for the W channel. The W queue and the
       W register slice between them hold four beats, a whole row, so a row
       can be sent in this sense while ``m_axi_wready_i`` holds its W beats
   * - A request to a poisoned key
     - POISON until software clears the key
   * - A write of a table that fails while a poison clear of the table runs
     - the key stays poisoned after the clear, unless the B's handshake on
       the port came one or more cycles before the setup cycle of the write
       to ``POISON_CLEAR`` (section Errors)
   * - A request while a maintenance command of its scope runs
     - if presented in or before the second access cycle of the command's
       write, it is accepted before the command takes effect and takes effect
       before the walk. If presented later, it may land on either side
   * - A descriptor write under traffic
     - requests issued after the APB write completes see the new value.
       Requests accepted but not yet issued may see either. Change the base
       or format only after flushing and invalidating the table
   * - A way mask write under traffic
     - later allocations use the new mask. Rows in removed ways stay, keep
       their dirty data, can hit, and are evicted or flushed as usual
   * - Response rows, MSHRs or write-back entries short
     - the tenant at its cap stops issuing and only it stalls
   * - Write-back buffer full at a fill
     - a clean row is not allocated. A row changed by updates waits for an
       entry, and its tenant's later misses may stall on the MSHR cap
   * - A register write and a hardware event on one register in one cycle
     - as stated under Register map

Isolation between tenants
-------------------------

Tenants share the issue slot, the data array, the AXI port, the fill replay
and the response port. Take a tenant U whose host grants response credits and
keeps ``rsp_tready_i`` high, and which stays below its MSHR, response-row and
write-back minimums. The other tenants can then delay each request of U,
compared with U alone, by at most the sum of:

* 4 cycles for each issue slot given to other tenants ahead of U's request,
  which is at most the sum of their weights plus one less than their number,
  and 3 cycles for a slot already started without a request. While a
  maintenance walk runs, a walk slot can follow each of those slots and one
  can come just before U's,
* one AR pick for each other tenant's weight, plus one less than their
  number, at one pick a cycle while ``m_axi_arready_i`` is high, and one more
  cycle with ``m_axi_arready_i`` high when the AR register slice holds two
  reads of other tenants as U's read becomes ready. The slice fills only
  while ``m_axi_arready_i`` is low,
* 4 cycles for each waiter of another tenant's fill that is replayed ahead of
  U's, which is at most one for each MSHR the other tenants hold, plus two
  that were already taken from their lists for replay when U's fill
  completed,
* 4 cycles for each other tenant at the response port, and 3 for a response
  already under way.

These terms hold only while the other tenants have no operation in a data
array bank when U's request issues and none arrives in U's bank before U's.
Each bank queue serves all tenants in order, and no request issues while any
bank lacks room for a slot (section Issue), so operations of other tenants in
the banks add a delay that this list does not bound.

A miss latency in this bound is counted from the cycle in which the request
is presented to its first response beat, less the time the memory takes from
its AR handshake to its last R beat, which the block does not control. The
port registers (section Port registers) add the same cycles to every request
of U, alone or not, so they add to no term above but the AR slice's. A
tenant whose queue head is not eligible takes no issue slot, AR pick or port
cycle, so once its issued requests have drained it delays no other tenant.

A tenant that holds no response credit keeps its completed responses in its
response rows. Once it holds its response cap, or every row not owed to
another tenant's minimum, it stops issuing, and ``m_axi_rready_o`` stays high
because every fill already has its row.

A write of ``TENANT_WEIGHT`` takes effect at the next round of issue and the
next refill of each memory-port picker. Reads already in flight were picked
under the old weights, so the read bytes returned follow the new weights from
one memory latency after the write.

Hit latency
-----------

Unloaded, a lookup hit shows its first beat on ``rsp_tdata_o`` at most 12
cycles after the cycle in which ``req_valid_i`` was high, with
``rsp_tready_i`` high and a response credit held.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - request captured in the port register
   * - 1
     - request captured in its tenant queue
   * - 2
     - weighted issue
   * - 3
     - H3 hashes, descriptor read
   * - 4
     - tag RAM read, checks, address add, sketch region add
   * - 5
     - way compare, MSHR and write-back match, decision
   * - 6
     - bank queue grant
   * - 7
     - data RAM read
   * - 8
     - SECDED correction
   * - 9
     - response buffer write and output selection
   * - 10
     - beat taken into the response register slice
   * - 11
     - first beat on the response port

A stream of lookup hits with the response port always ready uses every cycle
of the port.

Admission and replacement
-------------------------

A row can live in any of the 16 ways of one set. Its set is the H3 hash of its
34-bit key ``{table, row}`` under the matrix ``H3_SET``, taken modulo
``NumSets``. The key holds the row index in bits 27:0 and the table in bits
33:28. The four sketch hashes use ``H3_SKETCH0`` to ``H3_SKETCH3`` the same
way. Bit i of the key selects row i of a matrix, and the hash is the XOR of
the selected rows. The table gives the rows in hex, 8 bits for ``H3_SET`` and
14 bits for each sketch matrix. They are the matrices of the package
``bzt_pkg``, generated with a fixed seed by ``scripts/gen_h3.py``.

=======  ==========  ==============  ==============  ==============  ==============
Key bit  ``H3_SET``  ``H3_SKETCH0``  ``H3_SKETCH1``  ``H3_SKETCH2``  ``H3_SKETCH3``
=======  ==========  ==============  ==============  ==============  ==============
0        9A          2421            2AB6            0E71            2878
1        20          0DB5            0A0C            3D45            278F
2        FF          316A            3FB0            2468            3E3F
3        64          24E5            035D            2885            0D7D
4        07          0066            0AF5            023E            1E5D
5        70          3899            1A40            33DF            3215
6        B3          2910            2186            1A12            386E
7        F4          2DDE            148D            1A8A            2179
8        26          01EB            1652            07E2            20EF
9        B6          17D3            1874            0A56            0DEC
10       C9          0391            3D96            2FD6            2C5B
11       E1          0054            1C07            3191            390B
12       3C          0DB2            15F2            0DF8            1126
13       A2          1635            1E68            095C            0D3C
14       38          1DBA            0465            2BE8            086D
15       2F          27E4            12AC            3BFA            08A9
16       E0          2893            34C8            0549            168E
17       05          2119            1CE8            2EE3            28A3
18       05          2331            1F6D            27EF            2437
19       F3          209D            1BD5            0BBA            219E
20       BA          38ED            3BA5            164D            3356
21       0D          16A0            3F77            333A            3A6C
22       04          2170            381B            1C61            22AE
23       72          2B66            1F77            114C            0C8A
24       42          11EC            0C9E            1032            3B51
25       CD          06B0            09B3            3D30            2E53
26       C2          10D6            19BF            35F0            0ABF
27       BF          3F91            000C            16C2            14E1
28       C4          35A9            39F0            22C7            01DA
29       8F          1A7D            3D56            19FB            2639
30       C7          0526            0D85            3DA8            11C7
31       FA          11B3            2500            14CF            1EF9
32       5E          2835            03C9            0173            1CB1
33       B1          0177            1E16            2331            3898
=======  ==========  ==============  ==============  ==============  ==============

A missing row is read from HBM into an MSHR. It is placed in the cache
(admitted) whatever its estimate when the tenant's way mask holds an invalid
way not reserved by another miss. Otherwise it is admitted only if a victim
exists and the row's count-min estimate is greater than the victim's. A miss
with neither a free way nor a victim is not admitted. A miss served from the
write-back buffer goes through the same rule. Every miss adds one to either
``ADMITS`` or ``REJECTS`` of its tenant, a few cycles after its ``MISSES``
count, so once the block is idle the two add up to ``MISSES``.

A row's estimate is the minimum of its four counters in the requesting
tenant's region. A lookup increments the counters by conservative update,
raising only those at the minimum and saturating at 15, and its estimate is
taken after its own increment. This holds for every lookup not answered
DECERR, whether it hits, misses or merges. An update reads the estimate and
writes nothing. The victim's estimate is read from the region of the current
owner of the victim's table. If that owner is at or above ``NumTenants``, the
victim is looked up as if the region had base 0 and log2 size 0.

Each tenant's region is set by ``TENANT_SKETCH`` and is the same in all four
hash rows. A counter index is the region base in words times 16, plus the H3
hash modulo the region size in counters. A log2 size above 10 acts as 10, and
a region that runs past the last word wraps to word 0. Regions of different
tenants should not overlap.

Each tenant counts its lookups that increment, and after each window of
``TENANT_AGING`` lookups its counters are halved. The lookup that completes a
window belongs to the old window, and its increment is halved with the rest.
The halving applies to everything after it. A miss compares the two estimates
on one scale. When the requesting tenant's counters are halved after the
miss's own lookup and before its victim's estimate is read, the miss's own
estimate is halved too. That is the case for a miss by the lookup that
completes a window, unless the halving has to wait for a sweep. A counter word
is read as halved from that point on, while a background sweep rewrites the
region. Sweeps run one at a time, lowest waiting tenant first, and a sweep
covers the region as set when it starts. If a tenant's previous sweep is still
waiting or running when a window completes, the halving waits until that sweep
has finished, and lookups in the meantime still belong to the old window. A
window of 0 turns aging off.

A write of ``TENANT_AGING`` does not restart the count. The lookups counted
since the last halving are kept, and the window completes at the first lookup
that brings the count to the new value or above it, so the first window after
a write can be shorter than the value written. While the window is 0 the
count is held, and a halving already waiting for a sweep still takes place.

RRIP uses 2-bit values. A hit sets the way's value to 0. A new row is placed
at 2. A victim is the lowest-numbered way of value 3 among the tenant's
ways not reserved by another miss, after aging all those ways equally until
one reaches 3. The aged values are stored in those ways at the decision,
whether or not the row is later admitted. Invalid ways are taken first,
lowest-numbered first, and then no way is aged.

A row not admitted is dropped if clean. If updates changed it, it is written
to HBM.

Memory port
-----------

Fills and write-backs of all tenants share the AXI port by deficit round robin
on the tenant weights. The AR channel and the AW channel each have their own
picker, and each tenant has a read deficit and a write deficit, counted in
rows. A picker chooses by round robin among the tenants that have a
transaction of its channel waiting and a deficit of that channel above zero,
and every pick spends one row of that deficit. A picker's round ends when none
of its waiting tenants has deficit left. It then adds each of those tenants'
weight to their deficit of its channel, a weight of 0 counting as 1. Reads
are thus shared by weight among the reads of all tenants, and write-backs by
weight among the write-backs, whatever the other channel carries. A stalled AW
channel never holds up reads, and a stalled AR channel never holds up writes.

The weights divide the port only while tenants have reads waiting for it.
When the tenants' MSHRs rather than the port limit their reads, as with 16
MSHRs against a memory slower than about 150 cycles, each tenant's read bytes
follow the MSHRs it holds and its issue share, and need not match the
weights.

A write-back is charged to the tenant whose miss caused it, or, for a
maintenance write-back, to the owner of its table. ``WB_BYTES`` of that
tenant adds 256 when the write's AW is taken into the block's AW register
slice, which is one cycle before the AW can first be on the port, so the
count leads the AW handshake by one cycle or more (by more while
``m_axi_awready_i`` holds back the AWs in the slice).

A read ID is not reused before the last R beat of its burst, and a write ID
not before its B. R and B are accepted in every cycle out of reset (section
Reset), and reach the block one cycle after their handshake. W beats
follow AW order, and the W beats of a write may be sent before its AW
handshake, as AXI permits.

The block never has a read and a write of one row outstanding at the same
time, nor two reads or two writes of one row. A read of a row is not issued
while a write of that row waits to be sent or awaits its B, a second read of
a row waits for the last R beat of the first, also when that read failed,
and a second write of a row waits for the B of the first. Reads and writes of
different rows are issued in any order.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - Correctable bit in a data word
     - data corrected, ``ECC_CORRECTED`` incremented
   * - Uncorrectable word read by a lookup
     - POISON, logged
   * - Uncorrectable word read by an update hit
     - POISON, the update is dropped, the row stays, logged
   * - Update of the same row in close succession that takes over the result
       of such an update
     - POISON, the update is dropped, the row stays, not logged again
   * - Uncorrectable word in a dirty row being written back
     - the write is not sent, the key is poisoned. Logged as uncorrectable
       data and as write suppressed
   * - SLVERR or DECERR on any R beat of a fill
     - every request waiting on the fill gets POISON, the row is not placed,
       logged
   * - SLVERR or DECERR on B
     - the key is poisoned, logged
   * - A fill waiting for a write of its key whose B carries an error
     - the fill is not sent. Its requests get POISON. The B is the only
       error event, logged as ``WRITE``
   * - Request to a disabled table, wrong tenant or row out of range
     - DECERR, counted in ``DECERRS`` of the tenant
   * - Request or payload without a credit
     - not accepted, logged

A poisoned key returns POISON to every request until software clears it with
``POISON_CLEAR``. The poison store holds 16 keys, two per tenant (four per
tenant in the layout build), charged to the owner of the key's table. When a
tenant's share is full, a further poisoning poisons the whole table of that
key, and every request to the table returns POISON until it is cleared. The
B error and the table poisoning are then two events in one cycle, ``WRITE``
(or ``WRITE_SUPPRESSED``) and ``POISON_FULL``, so ``ERR_COUNT`` grows by two.
The write's own event is logged ahead of ``POISON_FULL``, which sets
``overflow``.

A write to ``POISON_CLEAR`` starts a maintenance invalidate. A clear of one
table is an invalidate of that table in the place of the table's current
owner, and a clear of every table is an invalidate with scope all. The write
is refused in the same cases as a ``MAINT_CMD`` of that place (section
Maintenance). The invalidate drops every copy of the table's rows, including
a clean copy of a poisoned key that holds a newer value than HBM (a flushed
row whose write failed), which a later eviction would otherwise lose.

The clear completes as any command does (section Maintenance). The block
then lifts the poisoned keys and the
table poison of that table, or of every table, within eight cycles. Until
then every request to a poisoned key or table returns POISON, so no copy of it
can be read back during the walk. A ``MAINT_CMD`` that completes in the same
place lifts nothing.

A clear lifts only the poisonings recorded before it was written. A B reaches
the block in the cycle after its handshake on the port (section Port
registers). A key or table poisoned by a B whose handshake on the port came
one or more cycles before the setup cycle of the write to ``POISON_CLEAR`` is
lifted. A B with an error whose handshake is in the setup cycle or later keeps
its key poisoned until a later clear, and keeps the key's table poisoned where
the table is poisoned or the share is full, also when the key or table was
poisoned before. This covers the writes of the clear's own walk and the writes
of the table sent after the walk, because HBM did not take their data. A
write suppressed for an uncorrectable word counts from the cycle in which it
is suppressed.

Error log
~~~~~~~~~

The log keeps the first error after a clear: its code, tenant and table in
``ERR_STATUS`` and its row in ``ERR_ROW``. For a payload error, table and row
read zero. Every error event, logged or not, adds one to ``ERR_COUNT`` and
sets ``IRQ_STATUS[0]``. An event that finds the log already holding an error
sets ``overflow``. When several events occur in one cycle, the one of highest
priority in the table below is logged and the others set ``overflow``.
``ERR_CLEAR`` zeroes ``ERR_STATUS``, ``ERR_ROW`` and ``ERR_COUNT``.

The log and the poison store are independent. ``POISON_CLEAR`` leaves the
log as it is, and ``ERR_CLEAR`` lifts no poison. A ``WRITE`` or
``WRITE_SUPPRESSED`` event can therefore be logged for a key that a clear
written just before it leaves poisoned (section Errors).

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Priority in one cycle
     - Event
   * - 1
     - ``ECC_UNCORRECTABLE``
     - 3
     - uncorrectable word read from the data array
   * - 2
     - ``FILL``
     - 4
     - SLVERR or DECERR on a fill
   * - 3
     - ``WRITE``
     - 5
     - SLVERR or DECERR on B
   * - 4
     - ``WRITE_SUPPRESSED``
     - 5
     - write not sent because its row holds an uncorrectable word
   * - 5
     - ``NO_CREDIT``
     - 1 (highest)
     - request without a credit
   * - 6
     - ``NO_PAY_CREDIT``
     - 2
     - payload without a credit
   * - 7
     - ``POISON_FULL``
     - 5
     - poison store share full, table poisoned

The events of priority 5 come from one source. It reports at most one per
cycle, except a write error that fills its tenant's poison share, which is
reported with ``POISON_FULL`` in the same cycle (section Errors).

Reset
-----

While ``rst_ni`` is low every ready, valid and credit output is low and
``irq_o`` is low. ``pay_tready_o``, ``m_axi_rready_o`` and ``m_axi_bready_o``
stay low in the first cycle after reset and are high from the second on.
After reset:

* every tenant's request and payload credits are all held by the host, and
  response credits are zero;
* the cache is empty, and no key is poisoned;
* every register holds the reset value in the register map;
* every sketch counter reads as zero. The counters are cleared in the
  background, which takes 1,024 cycles on an idle block and up to about
  4,096 cycles under full load, and no aging sweep starts before the clear
  has finished.

A request in the first cycle after reset is accepted. The block has one reset
domain. The AXI port is reset with it, so the memory side must be reset at
the same time, as AXI4 requires. Asserting ``rst_ni`` mid-traffic then drops
every request, response, payload and dirty row held, and HBM keeps what it
had.

Maintenance
-----------

A flush writes every dirty row in scope to HBM and leaves it clean in the
cache. An invalidate writes every dirty row in scope and drops every row in
scope. The scope is one table, one tenant (the tables it owns when the walk
visits each row) or all. Write ``MAINT_CMD`` to start one. A write to
``POISON_CLEAR`` also starts an invalidate (section Errors).

A command waits until every request of the tenants in its scope, accepted
before the command, has taken effect. It then walks the sets, and reports
completion once every write it caused, and every write pending at the end of
the walk, has its B. Only tenants in scope are waited for. Completion sets the
command's bit in ``MAINT_DONE`` and ``IRQ_STATUS[1]``.

The block has one place for a waiting command per tenant (for table and
tenant scopes, indexed by the owner of the table or by the tenant) and one
for scope all. A place is taken from the write of its command until the
command completes, and for a poison clear until its poison is lifted.
The set walk runs for one command at a time, in the order in which their
waits end.

A write to ``MAINT_CMD`` is refused in any of these cases:

* the op is not 1 or 2,
* the scope is 3,
* the scope is a tenant at or above ``NumTenants``,
* the scope is a table whose owner is at or above ``NumTenants``,
* the command's place is taken,
* a tenant in the command's scope still has requests outstanding from before
  an earlier command of another place (that command is still waiting for
  them), including a command written in the cycle before.

A write to ``POISON_CLEAR`` is refused in the same cases, taking its command
as invalidate, table scope for the table in bits 5:0, or scope all when
bit 8 is set.

A refused command gets ``PSLVERR``, has no effect and adds one to
``MAINT_STATUS.refused``. The refused count saturates at 255 and is cleared
only by reset. A write to ``MAINT_CMD`` or ``POISON_CLEAR`` with partial
strobes gets ``PSLVERR`` but is not counted as refused.

Register map
------------

Every register is 32 bits. Every access, read or write, takes three cycles:
the setup cycle and two access cycles, with ``pready_o`` low in the first
access cycle and high in the second. Read data, ``PSLVERR`` and the refusal
of a maintenance command are decided in the first access cycle from the
state in that cycle. A write takes effect at the end of the second access
cycle.

A write gets ``PSLVERR`` and has no effect in these cases:

* its strobes are not ``4'hF``, at any address, listed or not,
* it goes to a read-only register,
* it is a refused maintenance command or poison clear.

Reads never get ``PSLVERR``. Unlisted offsets, and the registers and counters
of tenants at or above ``NumTenants``, read zero and ignore writes without
``PSLVERR``. Write-only registers read zero.

When a write and a hardware event meet on one register in one cycle, the
outcome is:

* A write that clears a counter, ``ECC_CORRECTED`` or the error log clears
  first, and the event of that cycle is still counted or logged.
* In ``IRQ_STATUS`` and ``MAINT_DONE``, a bit set by an event in the cycle of
  a write-one-to-clear stays set.

Global registers
~~~~~~~~~~~~~~~~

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
     - 0x425A4552
     - block identifier
   * - 0x004
     - ``CONFIG``
     - RO
     - build
     - [0] training, [7:4] tenants, [15:8] log2 sets, [23:16] MSHRs,
       [31:24] response rows
   * - 0x008
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] error event, [1] maintenance done
   * - 0x00C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [1:0] enables for the bits above
   * - 0x010
     - ``MAINT_CMD``
     - WO
     - 0
     - [1:0] op (1 flush, 2 invalidate), [3:2] scope (0 table, 1 tenant,
       2 all), [13:8] table, [18:16] tenant
   * - 0x014
     - ``MAINT_STATUS``
     - RO
     - 0
     - [7:0] waiting or walking per tenant place, [8] all place busy,
       [9] walk running, [23:16] refused count
   * - 0x018
     - ``MAINT_DONE``
     - W1C
     - 0
     - [7:0] done per tenant place, [8] done for scope all
   * - 0x020
     - ``ERR_STATUS``
     - RO
     - 0
     - [0] valid, [1] overflow, [7:4] code, [10:8] tenant, [21:16] table
   * - 0x024
     - ``ERR_ROW``
     - RO
     - 0
     - [27:0] row index of the logged error
   * - 0x028
     - ``ERR_COUNT``
     - RO
     - 0
     - error events since the last clear, saturating
   * - 0x02C
     - ``ERR_CLEAR``
     - WO
     - 0
     - any write clears the log and ``ERR_COUNT``
   * - 0x030
     - ``POISON_CLEAR``
     - WO
     - 0
     - [5:0] table, [8] all tables. Invalidates that table, or every
       table, then clears its poisoned keys and table poison
   * - 0x034
     - ``ECC_CORRECTED``
     - RO, write clears
     - 0
     - corrected words, saturating

Bits of ``MAINT_STATUS`` and ``MAINT_DONE`` for tenant places at or above
``NumTenants`` read zero.

Tenant registers
~~~~~~~~~~~~~~~~

Tenant t's registers are at 0x100 + 0x20 x t.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Reset
     - Fields
   * - 0x00
     - ``TENANT_WAY_MASK``
     - 0xFFFF
     - [15:0] ways the tenant may allocate into
   * - 0x04
     - ``TENANT_WEIGHT``
     - 1
     - [3:0] weight for issue and for the memory port. A write of 0 is
       stored as 1 and reads back as 1
   * - 0x08
     - ``TENANT_MSHR_QUOTA``
     - min ``NumMshrs/(2 x NumTenants)``, cap ``NumMshrs``
     - [7:0] reserved minimum, [15:8] cap
   * - 0x0C
     - ``TENANT_RSP_QUOTA``
     - min ``NumRespRows/(2 x NumTenants)``, cap ``NumRespRows``
     - [7:0] minimum, [15:8] cap
   * - 0x10
     - ``TENANT_WB_QUOTA``
     - min 1, cap 16
     - [7:0] minimum, [15:8] cap
   * - 0x14
     - ``TENANT_SKETCH``
     - base ``t x 1024/NumTenants``, log2 size ``log2(1024/NumTenants)``
     - [9:0] region base in words, [19:16] log2 region size in words
   * - 0x18
     - ``TENANT_AGING``
     - 0
     - [23:0] lookups per aging window, 0 turns aging off

The sum of the minimums of a pool must not exceed its size. A tenant below
its minimum may take an entry. Otherwise it may take one below its cap while
the pool holds an entry not owed to another tenant's minimum. At the reset
quotas of the full-size build, one tenant alone can therefore hold 36 MSHRs
and 36 response rows (64 less the other seven tenants' minimums of 4), which
is estimated to give it about 80% of the read bandwidth against a 150-cycle
memory. Clear the MSHR and response-row minimums of idle tenants to give it
the whole pool.

A write-back minimum of 0 is allowed for a tenant that sends no updates. Such
a tenant only needs an entry to evict another tenant's dirty row, and while it
cannot take one, its miss is not allocated instead of waiting. A tenant that
sends updates must have a write-back minimum of at least 1. With 0, its
changed rows wait for an entry that no other tenant is owed, possibly for as
long as the other tenants keep the pool full, and a flush or invalidate that
reaches one of its dirty rows waits at that set, and so does every later
command (section Maintenance).

Counters
~~~~~~~~

Tenant t's counters are at 0x200 + 0x20 x t. Each is 32 bits, wraps, and is
cleared by a write of any value.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x00
     - ``HITS``
     - requests that hit a way
   * - 0x04
     - ``MISSES``
     - requests that allocated an MSHR, from HBM or from the write-back buffer
   * - 0x08
     - ``ADMITS``
     - misses that the admission rule accepted
   * - 0x0C
     - ``REJECTS``
     - misses that the admission rule refused
   * - 0x10
     - ``WB_BYTES``
     - bytes of write-backs charged to the tenant, 256 a row, counted as the
       AW enters the AW register slice (section Memory port)
   * - 0x14
     - ``STALLS``
     - cycles in which the tenant's queue head was valid but not eligible to
       issue
   * - 0x18
     - ``DECERRS``
     - requests answered with DECERR

A merge into a pending miss counts as neither hit nor miss. An admitted row
can still fail to be placed when the write-back buffer is full at its
retirement.

Table descriptors
~~~~~~~~~~~~~~~~~

Table n's descriptor is at 0x400 + 0x10 x n.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Reset
     - Fields
   * - 0x0
     - ``TABLE_CTRL``
     - 0
     - [0] enable, [1] format (0 FP32, 1 BF16), [6:4] owner tenant
   * - 0x4
     - ``TABLE_BASE_LO``
     - 0
     - [31:8] base address bits 31:8. Bits 7:0 read zero
   * - 0x8
     - ``TABLE_BASE_HI``
     - 0
     - [7:0] base address bits 39:32
   * - 0xC
     - ``TABLE_ROWS``
     - 0
     - [28:0] row count. A row index must be below it
