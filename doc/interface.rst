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
     - high whenever reset is released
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
     - last of the four beats of a row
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
     - ``m_axi_rready_o`` is high whenever reset is released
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
     - training only. ``m_axi_bready_o`` is high whenever reset is released

Every burst moves one row: address ``base + row x 256``, length 3 (four
beats), size 6 (64 bytes), burst INCR, cache ``4'b0011``, prot ``3'b000``. A
row never crosses a 4 KiB boundary because bases are 256-byte aligned. W beats
follow AW in AW order. Reads and writes may be reordered by the memory, and
read data of different IDs may interleave. Beats of one read ID arrive in
order.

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
     - write data, strobes and protection. Strobes other than ``4'hF`` on a
       write give ``PSLVERR``
   * - ``pready_o``, ``prdata_o``, ``pslverr_o``
     - out
     - 1, 32, 1
     - ``pready_o`` is high in the access phase, so every access takes two
       cycles
   * - ``irq_o``
     - out
     - 1
     - level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` not zero

Request and credits
-------------------

The host keeps a request credit count per tenant, 16 after reset, and a
payload credit count per tenant, 8 after reset. It may present a request for
a tenant only while that tenant's request credit count is above zero, and
spends one credit with it. The block returns a credit with a one-cycle pulse
on ``req_credit_o`` when the request leaves its tenant queue. Several tenants'
bits may pulse in one cycle, and a bit never pulses twice in one cycle.

A request presented for a tenant whose queue is full is not accepted. It gets
no response and is logged as ``NO_CREDIT``. The same holds for a tenant number
at or above ``NumTenants``.

An update must be followed by its payload: four beats on the payload port with
``pay_tid_i`` set to its tenant and ``pay_tlast_i`` on the fourth. Each tenant's
payloads come in the order of that tenant's update requests. A payload may
start before or after its request is presented, and payloads of different
tenants may interleave beat by beat. The host spends one payload credit per
payload and may send a payload only while it holds one. The credit returns
with a pulse on ``pay_credit_o`` when the update issues. A payload beyond the
eight rows of a tenant is dropped and logged as ``NO_PAY_CREDIT``.

An update does not issue until its whole payload has arrived. An update whose
payload never arrives stalls only its own tenant.

Response credits start at zero for every tenant after reset. A pulse on
``rsp_credit_i[t]`` grants tenant t one response credit. A response of tenant
t starts only while t holds a credit, and its first beat spends it. The count
saturates at 255.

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

Responses of one tenant leave in completion order, which for requests to one
row is acceptance order. Responses of different tenants are interleaved by
round robin among tenants holding a credit, a whole response at a time. A
response is never interleaved with another on the port.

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
   * - A request to a poisoned key
     - POISON until software clears the key
   * - A request while a maintenance command of its scope runs
     - if accepted before the command was written, it takes effect before the
       walk. If accepted after, it may land on either side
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
     - request captured in its tenant queue
   * - 1
     - weighted issue
   * - 2
     - H3 hashes, descriptor read
   * - 3
     - tag RAM read, checks, address add, sketch region add
   * - 4
     - way compare, MSHR and write-back match, decision
   * - 5
     - bank queue grant
   * - 6
     - data RAM read
   * - 7
     - SECDED correction
   * - 8
     - response buffer write and output selection
   * - 9
     - first beat on the response port

The block starts at most one request every four cycles. A stream of lookup
hits with the response port always ready uses every cycle of the port.

Admission and replacement
-------------------------

A missing row is read from HBM into an MSHR. It is placed in the cache only if
the tenant's way mask holds an invalid way not reserved by another miss, or if
its count-min estimate exceeds that of the victim chosen by RRIP among the
tenant's ways. Lookups increment the row's four counters by conservative
update, saturating at 15. Updates read the estimate and do not count.

Each tenant's counters live in a region of every hash row, set by
``TENANT_SKETCH``. After ``TENANT_AGING`` lookups of the tenant, its counters
are halved. A window of 0 turns aging off.

RRIP uses 2-bit values. A hit sets the way's value to 0. A new row is placed
at 2. A victim is the lowest-numbered way of value 3 among the tenant's
ways not reserved by another miss, after ageing all those ways equally until
one reaches 3. Invalid ways are taken first, lowest-numbered first.

A row not admitted is dropped if clean. If updates changed it, it is written
to HBM.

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
   * - Uncorrectable word in a dirty row being written back
     - the write is not sent, the key is poisoned, logged
   * - SLVERR or DECERR on any R beat of a fill
     - every request waiting on the fill gets POISON, the row is not placed,
       logged
   * - SLVERR or DECERR on B
     - the key is poisoned, logged
   * - A fill waiting for a write of its key whose B carries an error
     - the fill is not sent. Its requests get POISON
   * - Request to a disabled table, wrong tenant or row out of range
     - DECERR, counted in ``DECERR`` of the tenant
   * - Request or payload without a credit
     - not accepted, logged

A poisoned key returns POISON to every request until software clears it with
``POISON_CLEAR``. The poison store holds 16 keys, two per tenant (four per
tenant in the layout build), charged to the owner of the key's table. When a
tenant's share is full, a further poisoning poisons the whole table of that
key, and every request to the table returns POISON until it is cleared. The
error is logged as ``POISON_FULL``.

Reset
-----

While ``rst_ni`` is low every ready, valid and credit output is low and
``irq_o`` is low. After reset:

* every tenant's request credit count is 16 and payload credit count is 8,
  held by the host, and response credits are zero;
* the cache is empty, and no key is poisoned;
* every register holds the reset value in the register map;
* the sketch is cleared in the background over the first 1,024 cycles, and
  counters not yet cleared read as zero.

A request in the first cycle after reset is accepted. The block has one reset
domain. Asserting ``rst_ni`` mid-traffic drops every request, response,
payload and dirty row held, and HBM keeps what it had. The AXI port is reset
with it, so the integrator must reset the memory side at the same time or
discard responses to IDs issued before the reset.

Maintenance
-----------

A flush writes every dirty row in scope to HBM and leaves it clean in the
cache. An invalidate writes every dirty row in scope and drops every row in
scope. The scope is one table, one tenant (the tables it owns when the walk
visits each row) or all. Write ``MAINT_CMD`` to start one.

A command waits until every request of the tenants in its scope, accepted
before the command, has taken effect. It then walks the sets, and reports
completion once every write it caused, and every write pending at the end of
the walk, has its B. Only tenants in scope are waited for.

The block holds one waiting command per tenant (for table and tenant scopes,
indexed by the owner of the table or by the tenant) and one for scope all.
A command whose place is taken is refused with ``PSLVERR`` and counted in
``MAINT_STATUS.refused``. The set walk runs for one command at a time, in the
order in which their waits end.

Register map
------------

Every register is 32 bits. Unlisted offsets read zero and writes to them are
ignored. A write to a read-only register gives ``PSLVERR``. Counters and the
error log are cleared by writing as stated.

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
     - [0] error logged, [1] maintenance done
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
       [9] walk running, [23:16] refused count (saturates)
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
     - errors since the last clear, saturating
   * - 0x02C
     - ``ERR_CLEAR``
     - WO
     - 0
     - any write clears the log and ``ERR_COUNT``
   * - 0x030
     - ``POISON_CLEAR``
     - WO
     - 0
     - [5:0] table, [8] all tables. Clears poisoned keys and the table
       poison of that table, or of every table
   * - 0x034
     - ``ECC_CORRECTED``
     - RO, write clears
     - 0
     - corrected words, saturating

The log keeps the first error after a clear, and ``overflow`` is set when a
later error is lost. Error codes are 1 uncorrectable data, 2 fill error,
3 write error, 4 write suppressed, 5 request without credit, 6 payload
without credit, 7 poison store full.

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
     - [3:0] weight for issue and for the memory port, 0 reads as 1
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
     - [9:0] region base in words, [19:16] log2 region size in words (0 to
       10)
   * - 0x18
     - ``TENANT_AGING``
     - 0
     - [23:0] lookups per aging window, 0 turns aging off

The sum of the minimums of a pool must not exceed its size. A tenant below
its minimum may take an entry. Otherwise it may take one below its cap while
the pool holds an entry not owed to another tenant's minimum. Regions of
different tenants should not overlap and must lie inside 1,024 words.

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
     - misses whose row was admitted
   * - 0x0C
     - ``REJECTS``
     - misses whose row was not admitted
   * - 0x10
     - ``WB_BYTES``
     - bytes written to HBM for the tenant, 256 a row
   * - 0x14
     - ``STALLS``
     - cycles in which the tenant's queue head was not eligible to issue
   * - 0x18
     - ``DECERRS``
     - requests answered with DECERR

A merge into a pending miss counts as neither hit nor miss.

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
