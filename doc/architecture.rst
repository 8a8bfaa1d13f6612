Microarchitecture
=================

Bizerte-ERC is built from twelve units around one slot pipeline. A request
enters its tenant queue in ingress, is issued into a slot, is hashed and
checked by keyhash, and is decided by tagpipe. The decision sends the request
to the data array, to an MSHR, to the write-back buffer or straight to its
response row in egress. All units run on ``clk_i`` and reset together on
``rst_ni``. The shared package ``bzt_pkg`` holds every parameter, struct and
enum named below, so this page gives their meaning and timing rather than
their fields.

Sizes and variants
------------------

The build parameters and the fixed sizes are those of the interface
specification (section Parameters), and the RAMs section below gives each
array at full size. Ids in the package structs are sized for the full build.
A smaller build leaves their upper bits at zero and synthesis removes them.
The training and inference builds come from one core through the
``Training`` parameter. With it cleared, ingress never sees an update (the
top has no opcode port), and gradacc, wbuf and the AXI write channels are not
built. The other units leave out the registers that only updates and
write-backs use, as the table below lists. A few such fields stay in
registers that hold a whole package struct, such as the write-back fields of
the MSHR's retirement offer and of the tag pipeline's stages, and the two
update completion FIFOs of dataarr stay with their push held low. The
inference build loads these with constants, and synthesis removes them. csr
drives its poison mark and lift outputs in both builds, and the inference
core leaves them open.

.. list-table::
   :header-rows: 1

   * - Unit
     - Left out of the inference build
   * - boundary
     - payload and AW, W and B register stages, the request opcode, and the
       opcode in the response slice
   * - ingress
     - the payload buffer, and the opcode of queued requests and of the slot
   * - csr
     - the ``WB_BYTES`` counters, which read as zero
   * - tagpipe
     - dirty bits, write-back probes and bypass, victim reads, write-back
       allocations and forwards
   * - maint
     - the snapshot of writes in flight at the end of a flush
   * - mshr
     - changed flags, victim keys, formats, write-back copies, write waits,
       tracker ids and the history of write completions, and in the replay
       the waiters' opcodes, the scoreboard, the result chains, payload reads
       and the beats sent to gradacc
   * - dataarr
     - update placeholders, the update part of the bank schedule, update
       placement, forwarding and commit, payload reads, the victim read
       stream and its port pacing, the write-back error port of the log
       FIFO, and the write-back entry and format of queued operations
   * - egress
     - the opcode of response rows and of queued port beats, and payload
       read beats
   * - axim
     - the write deficits and the write round robin pointer, besides AW, W
       and B

The slot
--------

The tag pipeline starts at most one slot every four cycles. A slot carries a
request, a maintenance walk step or neither, and it always offers the MSHR
retirement that is waiting. ingress owns the slot timer. It starts a slot in
the first cycle allowed by the timer in which ``bank_room_i`` is high and a
request is eligible, maint asks for a step or mshr offers a retirement. No
slot of any kind starts while ``bank_room_i`` is low, because a retirement
and a walk step queue bank operations too. While requests and maint both
wait, they alternate: a request slot taken while maint waits gives maint the
next turn, and a walk slot clears the turn.

Cycles are counted from the slot cycle S, in which ``slot_o`` is valid. S is
cycle 3 of the hit path budget in the interface specification.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - S-1
     - ingress picks the tenant by weighted round robin and takes its response
       row and MSHR reservation
   * - S
     - the request and payload credits pulse. keyhash computes the H3 hashes
       and reads the descriptor. mshr and wbuf compare the key against their
       entries. tagpipe applies the retirement's tag write and way state
       change. ingress reads payload beat 0
   * - S+1
     - tagpipe reads the tag RAM at the set from keyhash. keyhash checks the
       descriptor, adds the address and the sketch region bases. mshr and wbuf
       answer their key matches. Payload beat 0 enters the response row
   * - S+2
     - tagpipe compares 16 ways, chooses the victim and decides. sketch reads
       the key's counters
   * - S+3
     - decision outputs are registered: the data array operations, the MSHR
       command, the write-back allocation, the admission request, the victim
       key, completions and counters. Every way state change of the slot is
       written by the end of this cycle
   * - S+4
     - earliest next slot. The last payload beat enters the response row
   * - S+5
     - keyhash hands the victim's counter indices to sketch
   * - S+5 or S+7
     - sketch answers the admission request

The next slot reads tags and way state in S+5, after every change of the
previous slot has been written, so no bypass exists between slots. The
retirement is written in S, before the request of the same slot reads, so the
retirement takes effect first.

Flow control
------------

A request, once issued, never waits for a per-tenant resource. Everything it
may need is taken in S-1, and a tenant that cannot get something stays in its
queue, so only that tenant stalls. A queue head is eligible when every row of
this table holds.

.. list-table::
   :header-rows: 1

   * - Condition
     - Source
   * - a lookup, or an update whose payload is in the payload buffer
     - ingress payload buffer
   * - a response row within the tenant's quota
     - ``rsp_can_take_i`` from egress
   * - one MSHR within the tenant's quota, in case the request misses
     - ``mshr_can_take_i`` from mshr
   * - room in every bank queue for one slot's operations, the retirement's
       included
     - ``bank_room_i`` from dataarr

Ingress picks among eligible tenants by weighted round robin, with the round
and quantum rules of the interface specification (section Issue). The
response row id (rid) is the request's handle from then on. The waiter
record of a merged request in mshr is indexed by rid, so merge lists cannot
overflow.

Response rows, MSHRs and write-back entries each have a per-tenant reserved
minimum and a cap, checked by one shared module (``bzt_quota``) by the rule
of the Interface specification, section Tenant registers. Every response uses a whole
row, updates included, and an update's payload waits in that row until it is
applied.

.. list-table::
   :header-rows: 1

   * - Resource
     - Taken
     - Released
   * - request queue entry
     - at acceptance
     - at issue in S-1. The credit pulses in S
   * - payload row
     - at the payload's first beat
     - at issue in S-1. The row is read in S to S+3 and the credit pulses in S
   * - response row
     - in S-1
     - after its last beat leaves the port
   * - MSHR reservation
     - in S-1
     - at the decision, when the request hits, merges, is poisoned or fails
       decode. On a miss or a write-back match it becomes the MSHR
   * - MSHR
     - at the decision
     - after its retirement, once its buffer has been copied out
   * - write-back entry
     - at the retirement or walk step that fills it
     - once its W beats have been sent and any MSHR copying from it has all
       four beats
   * - tracker entry
     - with its write-back entry
     - at B, or when its write is suppressed
   * - response credit
     - granted by the host
     - spent when egress starts the response

A tenant at its MSHR cap stops issuing until one of its misses retires. A
retirement that needs a write-back entry waits with its MSHR open, so a full
write-back buffer stalls only the tenants whose MSHRs fill up behind it.

Miss stream budget
~~~~~~~~~~~~~~~~~~

An all-miss stream at 90 percent of read bandwidth brings one row every 4.44
cycles, so each fill-buffer beat bank, gradacc and the W channel see the
loads below. A merged waiter adds its own accesses on top.

.. list-table::
   :header-rows: 1

   * - Resource
     - Lookup miss
     - Update miss
     - Load at one miss every 4.44 cycles
   * - fill-buffer accesses per bank
     - 2 (R write, copy read)
     - 2 (result write, copy read)
     - 0.45
   * - replay issue cycles
     - 0
     - 0
     - none, the allocating request takes its R beats on the way in
   * - gradacc beats
     - 0
     - 4
     - 0.90 for updates, shared with update hits
   * - payload reads from egress
     - 0
     - 4, one per bank
     - 0.23 of each egress bank
   * - W beats, dirty victim or changed row
     - 4 when the victim is dirty
     - 4
     - 0.90

Before this change an update miss also wrote its R beats into the buffer and
read them back for gradacc, which took four accesses per bank per miss. The
banks then ran at 0.90 with no slack for the copy reads of dataarr, which
cannot wait, and the measured read bandwidth stopped at 0.75. A lookup miss
read its beats back for egress, which took a replay issue cycle per beat and
left the issue stage busy in a mixed stream. Three other
cures were weighed. Two-port register files (the kit's 1R1W macros) would
need a new wrapper and model and add macro area to every bank. More banks
need more macros for the same 128 KiB. Copying the row to its destination as
the result is written is not possible, because the destination is known only
at retirement. Applying the allocating update on the way in costs four more
entries in the replay beat queue (about 4 K flops) and nothing in the RAMs.

W must carry one row per update miss, 0.90 beats a cycle. Wbuf reads a
write's beats one cycle before they are offered, and axim used to name only
the head of its W order, so a gap of one cycle followed every row and W
stopped at 0.80. axim also names the write after the head on
``write_next_o``, and wbuf starts reading it as soon as it has read the
head's last beat. The beats read early wait in wbuf's two-beat W queue.
Only a write whose AW has been picked is named, and its entry's beats are in
and checked by then, so an early read never meets a suppressed write.

Row states and ordering
-----------------------

A key is in one of four places: resident in a way, pending in an MSHR, in a
write-back entry that is not superseded, or only in HBM. A write-back entry
can hold the key beside an MSHR or a way, and the decision order below then
picks the newest row. Only tagpipe moves a key between places, at a decision
or a retirement. Every request to a row comes from the table's owner, so
issue order is acceptance order per row.

Tagpipe decides each request in the order of this table.

.. list-table::
   :header-rows: 1

   * - Decision
     - Action
   * - decode error
     - DECERR completion, payload dropped
   * - MSHR match
     - append a waiter to that MSHR. If its fill has failed, the request gets
       POISON
   * - poisoned key or poisoned table
     - lookup returns POISON, update is dropped with POISON
   * - tag hit
     - lookup: queue a read of the row. Update: queue a read-modify-write
       through gradacc and set dirty. The way's RRIP value becomes 0
   * - write-back match
     - allocate an MSHR whose fill is copied from that entry, with no AR. The
       entry keeps its row and still matches
   * - miss
     - allocate an MSHR, reserve a victim way and ask sketch for admission

The victim is the RRIP choice among the ways of the tenant's mask that no
other MSHR has reserved, invalid ways first. If no way qualifies, the MSHR
has no way and its row is not allocated. The victim stays resident and can
still hit until the MSHR retires. A row with merged waiters is pending, not
resident, so it can never be a victim.

Sketch compares estimates while the fill is outstanding and answers mshr,
which holds the result until the MSHR retires. It keeps the epoch of the
miss's own estimate, and halves that estimate at the compare when the
requesting tenant's counters were halved after the miss's lookup, so both
estimates are on one scale. A row whose reserved way is
still invalid at retirement is allocated whatever the answer.

When the fill completes (all four R beats, or the copy from a write-back
entry), mshr replays its waiters in merge order from the fill buffer. A lookup
copies the buffer into its response row. An update reads its payload from its
response row and runs the buffer through gradacc, and the result replaces the
buffer. mshr then offers the retirement. The request that allocated the MSHR
is served from the R beats on their way into the buffer. An update is applied
to each beat before its first write, so the buffer first holds the row with
that update. A lookup copies the beats to its response row as they arrive.
Both are done before any later waiter can read the buffer, which keeps merge
order. The section Mshr gives the replay pipeline.

The retirement closes the MSHR to merging in the slot where it takes effect.
The way is marked dirty if any waiter merged before then is an update,
replayed or not. The copy of the row to its destination is queued at
retirement and released only when every waiter merged before the retirement
has been replayed, so requests that follow are ordered behind it. An MSHR
allocated while a closed MSHR of its key is still valid is held behind it
until that MSHR is freed. A held MSHR sends no fill request and answers none
of its waiters, neither from its buffer nor with the POISON of a failed fill.
Its copy from a write-back entry still runs, because it needs no AR. Every
older waiter of the row is therefore answered before the new MSHR answers or
receives an R beat. The slot's key compare names the newest closed MSHR of
the key, and an MSHR is freed only after its own waiters, none of which waits
for a held MSHR, so the holds cannot wait on each other.

.. list-table::
   :header-rows: 1

   * - Outcome (``retire_e``)
     - When
     - Action
   * - ``RET_ALLOCATE``
     - admitted (or the reserved way still invalid), with a way, and the
       victim clean or a write-back entry free
     - read a dirty victim into a write-back entry, then write the row into
       the way, dirty if changed, at RRIP value 2
   * - ``RET_DROP``
     - not allocated, and the row is clean
     - nothing is written
   * - ``RET_WRITE``
     - not allocated, and the row was changed by updates
     - copy the row from the fill buffer into a write-back entry
   * - ``RET_ERROR``
     - the fill failed
     - nothing is allocated. The waiters were answered POISON

A row is not allocated when it is not admitted, has no way, or is clean with a
dirty victim while the write-back buffer is full. mshr offers a retirement
only when its destination can be taken in that slot. A retirement that needs
a write-back entry, for a dirty victim or for its own changed row, waits with
the MSHR open until an entry is free.

Each data bank serves its queue in order, with two exceptions. An update hit
is one queue entry that becomes its own placeholder once granted, and a fill
write waits until its buffer is final. Operations on other rows may pass
either, but no operation on the same row passes them. A following update to
the same row takes gradacc's forwarded result instead of reading the bank, so
back-to-back updates to one row sustain one per slot. Within a slot the
retirement's operations are queued first (victim read, then fill write), then
the request's, then the walk step's, so a lookup hitting the row just retired
reads after its fill write.

A write-back entry holds its row from copy-in until its W beats have been
sent, and forwards it to any MSHR allocated from it. An entry matched at a
slot's read stage is held there, so it cannot drain before the MSHR is
allocated, and it is released only when the MSHR has copied all four beats.
The entry keeps matching while it forwards and afterwards. Requests to the key
merge into the open MSHR, because an MSHR match is decided first, so an entry
never forwards to a second MSHR before the first copy is done. Once the MSHR
retires without placing the row, the next request is answered from the entry
again, with no AR and without waiting for W or B.

When a key is placed in a write-back entry (a dirty victim, a flushed row, or
a row that an MSHR changed and did not place), every older entry of that key
is marked superseded in the same slot. A superseded entry stops matching, and
the older entries still write in order. A row placed in a way while its entry
is unsent stays resident beside the entry, and so does a flushed row, whose
flush copies it into an entry and clears dirty. A tag hit is decided first,
so the entry serves only after the row has left its way. A clean row leaves
its way unchanged, so the entry still holds it, and a dirty row leaves through
a newer entry, which supersedes the older one.

An entry also stops matching once its last W beat has been taken, or, with an
uncorrectable word, once its suppression is due. A request to its key then
misses and its MSHR waits for the write's B through the tracker, as it does
once the entry is freed. Because the hold is taken only on a match, a probe of
the key in every slot (hits on a flushed row that is still resident, requests
to a poisoned key, or wrong-owner requests, which are probed before their
check) cannot keep a sent entry. Holds taken before it drained end within
three cycles, and the entry is then freed at one entry a cycle. An entry
matched again after its forward copy is held again, also when the match falls
in the cycle in which the earlier hold lapses.

Each write-back entry takes an outstanding-write tracker entry at allocation
and keeps its id until B, so the id names the write from copy-in to B and is
the AXI write ID. The holds that keep a read or a second write of a key
behind an outstanding write are kept in mshr and wbuf, not in axim. At the
decision, wbuf's match reports the newest write of the key that has not had
its B, and the MSHR records it (``wait_write``, ``wait_trk``). mshr sends the
fill request only after that write is done. An MSHR allocated from a
write-back entry sends no fill request and waits for no write, because the
write it would wait for is that entry's own and cannot change the data copied
from it. wbuf sends the AW of a key only
after the B of the older write of that key, so the writes of one key reach
HBM in entry order. An MSHR buffer is reused only after its row has been
copied out.

A suppressed write, or one answered with an error on B, poisons its key. Keys
are kept in a poison store separate from the tracker, and the tracker entry is
freed at B either way. Each tenant has a share of the store, charged to the
owner of the key's table. A poisoning that finds the share full poisons the
whole table instead. A miss whose key has a write pending waits for the newest such write. An
error on any write of the key is passed on to the completions of every newer
write of that key, so the waiting MSHR sees it, cancels its AR and completes
as a fill error. It reports no fill error event, because the write's error
was logged and no fill was sent. An error on the write of an entry that an
MSHR copied from does not reach that MSHR. Its waiters are answered with the
copied row, the row is placed as for any fill, and requests decided after the
B get POISON from the poison store until a clear drops the copy. An MSHR that copies from
a write-back entry holding an uncorrectable word completes as a fill error,
and the entry's own write is suppressed.

A software clear runs as an invalidate of the table, or of all, and csr
passes it to the poison store twice. At the register write it marks the keys
and table poison then held in the clear's scope, with one mark bit per
maintenance place. When the command is done it lifts what is still marked.
The walk therefore drops every clean copy of a poisoned key while the key
still decides as poisoned, so no request can bring a copy back in. A
poisoning after the mark, also of a key or table already marked, clears that
key's or table's marks, so a write that fails during or after the walk is
never lifted by a clear written before it failed.

Memory port
-----------

axim keeps one queue per tenant of pending fills and writes and serves them
by deficit round robin, with the rules given in the interface specification
(section Memory port). A write enters the W order when its AW is picked,
and axim publishes the tracker whose beats it takes next on
``write_next_o``, so W beats may go out before their AW handshake. It also
names the write after that one, and wbuf reads that write's beats once it
has read the four of the head. The first beat of the next write can then
follow the last beat of the one before in the next cycle, and W carries a
beat every cycle while writes are queued. A beat read still waits one cycle
when a copy-in writes the same beat bank.

A read ID is the MSHR id and a write ID the tracker id, so axim needs no ID
table. R
and B are always accepted, because every fill has a buffer and every write an
entry. An R beat never waits for the fill buffer. It is written in its
cycle, taken into the replay queue, or held in the write pool (section Mshr).

Port boundary
-------------

``bzt_boundary``, instantiated by the core, registers every port but the
clock, the reset and APB, so no port path reaches the logic of a unit. It
holds no state of its own beyond its registers. The interface specification
(section Port registers) gives the cycles that each register adds.

* Request, payload, response-credit, R and B inputs pass one register
  stage. Requests and payloads are credit-based, and R and B are always
  taken, so the stages need no ready. A payload beat is taken only while
  ingress's ``pay_tready_o`` is high, an R or B beat only while the
  boundary's own ``m_axi_rready_o`` or ``m_axi_bready_o`` register is high.
  axim's ``m_axi_rready_o`` and ``m_axi_bready_o`` are left open.
* The response stream, AR, AW and W pass one register slice each
  (``bzt_reg_slice``), a two-entry skid buffer. Its valid and data outputs
  and its upstream ready come from registers, and the port's ready only
  enables loads and moves the slice's occupancy. With the ready high the
  slice passes one transfer a cycle, so egress and axim see a ready that is
  high whenever the slice has room and no longer depends on the port.
* ``req_credit_o``, ``pay_credit_o`` and ``pay_tready_o`` are registers of
  ingress that drive their ports directly, and ``irq_o`` and the APB outputs
  belong to csr.

axim counts a written row for ``WB_BYTES`` at its own AW handshake, which is
now with the AW slice, one cycle or more before the AW handshake on the
port. Its W queue and the W slice together hold up to four beats, and its AW
register and the AW slice up to three writes whose beats may go ahead of
their AW handshake.

Data protection and errors
--------------------------

Each 64-bit data word is stored with an 8-bit (72,64) Hsiao SECDED check
byte, placed as the section RAMs gives. The check matrix is
``SecdedColumns`` in the package. A data RAM word holds the eight words of one
beat (576 bits).

An uncorrectable word makes its whole row poisoned. The flag travels with the
row's beats (``poison`` of ``rsp_beat_t``, ``acc_in_t`` and ``wb_beat_t``,
where a write-back beat carries it on the last beat), and gradacc carries it
with its forwarded result (Gradient accumulator, section Forwarding), so a
chain of updates stays poisoned from its first poisoned link. A lookup
hit streams beat 0 before beat 3 is decoded, so egress puts the status on the
last beat only.

.. list-table::
   :header-rows: 1

   * - Event
     - Found by
     - Outcome
   * - correctable bit in a data word
     - dataarr
     - corrected data is used, and the word is counted
   * - uncorrectable word on a lookup
     - dataarr
     - response POISON, logged once per row operation
   * - uncorrectable word on an update hit
     - dataarr
     - the whole write is suppressed, update POISON, logged
   * - forwarded result carrying the flag
     - gradacc
     - the whole write is suppressed, update POISON, not logged again
   * - uncorrectable word in a dirty row read for write-back
     - dataarr, then wbuf
     - logged as uncorrectable data, write suppressed and logged, key
       poisoned
   * - SLVERR or DECERR on R
     - axim, then mshr
     - fill error, as in the retirement table, logged
   * - SLVERR or DECERR on B
     - axim, then wbuf
     - key poisoned, logged
   * - request to a disabled table, wrong tenant or row out of range
     - keyhash, then tagpipe
     - DECERR response, payload dropped, counted
   * - request with no credit, or payload with no payload credit
     - ingress
     - not accepted, logged

csr logs the first error after a clear. It takes one error event per source
and cycle, and the lowest source wins a cycle with several.

.. list-table::
   :header-rows: 1

   * - Source
     - Unit and port
     - Codes
   * - 0
     - ingress ``err_o``
     - request without credit
   * - 1
     - ingress ``pay_err_o``
     - payload without credit
   * - 2
     - dataarr ``err_o``
     - uncorrectable data
   * - 3
     - mshr ``err_o``
     - fill error
   * - 4
     - wbuf ``err_o``
     - write error, write suppressed, poison store full

RAMs
----

Every RAM is single-port through the wrapper ``bzt_ram_sp``, which maps
arrays over 4,096 bits to the kit's macros and leaves smaller ones as flops.
A buffer that must be read and written in the same cycle is split into four
beat banks.

.. list-table::
   :header-rows: 1

   * - RAM
     - Owner
     - Organisation (full size)
     - Accesses per slot
   * - data
     - dataarr
     - 4 banks x 4,096 x 576 bits
     - up to 16 across banks
   * - tag keys
     - tagpipe
     - 256 x 544 bits (16 keys of 34 bits)
     - 1 read, 1 retirement write
   * - way state
     - tagpipe
     - flops: valid, dirty, reserved and a 2-bit RRIP value per way
     - as needed
   * - sketch
     - sketch
     - 4 banks x 1,024 x 65 bits (16 counters and an epoch bit)
     - 4 per bank
   * - fill buffers
     - mshr
     - 4 beat banks x 64 x 512 bits
     - 8 for a miss, plus 4 for each merged waiter that reads the buffer and
       4 for each merged update's result (section Miss stream budget)
   * - write-back data
     - wbuf
     - 16 x 4 x 512 bits
     - up to 12
   * - response buffer
     - egress
     - 4 beat banks x 64 x 512 bits, also holding issued updates' payloads
     - up to 16
   * - payload buffer
     - ingress
     - 4 beat banks x 64 x 512 bits (8 rows per tenant), held only until
       issue
     - 8

A data row of set s and way w is held in bank s mod 4, beat b at RAM word
((s div 4) x 16 + w) x 4 + b. Data word k of the beat (bits 64k+63 to 64k) is
at RAM bits 72k+63 to 72k, and its check byte at 72k+71 to 72k+64. The bank
RAMs are ``u_core.u_dataarr.g_bank[n].u_bank.u_ram`` below either top. In a
build without RAM macros their storage is the array ``g_flops.mem_q``, which
the testbench reads and changes to inject data errors.

Reset
-----

``rst_ni`` resets every control register, queue pointer, credit count, way
valid, dirty and reserved bit, and counter. RAM contents are not reset and are
never read before they are written. The sketch is the one exception. Each
bank keeps a written-since-reset bit per word, a word not yet written reads as
zero, and a clear pass writes the remaining words in free bank cycles. The
port outputs in and after reset, and the clear time, are given in the
Interface specification, section Reset. Inside the block, axim's
``fill_ready_o`` and ``write_ready_o`` and gradacc's ``mshr_ready_o`` also
stay low in the first cycle after reset. After reset the
host holds every request and payload credit and no response credit.

Unit interfaces
---------------

Every link below is a registered output of its producer unless it says
otherwise. A struct with a ``valid`` field is a one-cycle event, and the
consumer must take it in that cycle. Links with a ready signal say so. The
top-level ports of a unit are those of the interface specification, reached
through the port boundary (section Port boundary), and are not repeated.

Ingress
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``req_credit_o``, ``pay_credit_o``
     - to the top: per-tenant bit, cycle S
     - credit pulses of the issued request and of its payload
   * - ``err_o``, ``pay_err_o``
     - to csr: ``err_evt_t``
     - request without credit, payload without credit
   * - ``rsp_take_o``
     - to egress: ``rsp_take_t``, cycle S-1, combinational
     - takes the response row ``rsp_free_rid_i`` for the issued request.
       egress records tenant, tag and opcode of the row
   * - ``rsp_can_take_i``, ``rsp_free_rid_i``
     - from egress: per-tenant bit, ``rid_t``
     - the tenant may take a row now, and the row it will get
   * - ``mshr_reserve_o``
     - to mshr: ``mshr_reserve_t``, cycle S-1, combinational
     - reserves one MSHR for the issued request
   * - ``mshr_can_take_i``
     - from mshr: per-tenant bit
     - the tenant may reserve one more MSHR
   * - ``bank_room_i``
     - from dataarr: bit
     - every bank queue has room for one slot's operations
   * - ``slot_o``
     - to keyhash, tagpipe, maint, mshr, wbuf, dataarr: ``slot_t``, cycle S
     - the slot. ``issue`` is valid when ``req_valid`` is set
   * - ``pay_wr_o``
     - to egress: ``beat_wr_t``, cycles S+1 to S+4
     - the update's payload beats, moved into its response row
   * - ``maint_req_i``
     - from maint: bit
     - maint wants a walk step. The step is ``slot_o.maint_valid``
   * - ``retire_pending_i``
     - from mshr: bit
     - a retirement is offered, so an idle slot is worth starting
   * - ``epoch_i``
     - from maint: per-tenant bit
     - the tenant's maintenance epoch, stored with each accepted request
   * - ``accept_o``
     - to maint: per-tenant bit, combinational
     - a request was accepted this cycle, with the epoch above
   * - ``tenant_cfg_i``
     - from csr
     - the tenant weights
   * - ``stall_o``
     - to csr: per-tenant bit
     - the queue head was valid and not eligible in the previous cycle

The payload buffer holds the rows of every tenant in four beat banks. The move
reads beat k in S+k and writes it into the response row in S+1+k. A payload
beat that meets the move's read in its bank waits in a two-entry queue for
that bank, so ``pay_tready_o`` stays high. The second entry is needed only
at eight tenants, when beat k of five tenants arrives in the five cycles from
one move's read of bank k to the next one's.

Each beat bank is a ``bzt_queued_bank``, a single-port RAM behind
``bzt_ram_sp`` with a short queue of writes that yields to reads. The pooling
engine's reorder ring and gradient buffer use the same module. One instance
is one bank, and its parameters are ``Depth`` (words), ``Width`` (bits) and
``QueueDepth`` (writes that can wait).

.. list-table:: Ports of ``bzt_queued_bank``
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``rd_req_i``, ``rd_addr_i``
     - in: bit, address
     - a read, which takes the RAM in this cycle
   * - ``rd_data_o``
     - out: ``Width`` bits
     - the word read, valid only in the cycle after the read
   * - ``wr_req_i``, ``wr_addr_i``, ``wr_data_i``
     - in: bit, address, ``Width`` bits
     - a write, made in this cycle or queued
   * - ``wr_done_o``, ``wr_done_addr_o``
     - out: bit, address, combinational
     - a write is made in the RAM in this cycle, at this address

A read is never delayed. A write is made in its own cycle when there is no
read and the queue is empty, and otherwise joins the queue. The head of the
queue is written in every cycle without a read, so every write reaches the
RAM exactly once, in the order the writes arrived, and a word can be read
from the cycle after its ``wr_done_o``. You must keep to two rules:

* A write must not arrive in a cycle with a read while ``QueueDepth`` writes
  are waiting.
* A read must not name an address whose write is still queued. A write that
  arrives in the cycle of a read to the same address is made after it, so the
  read returns the old word.

The module asserts both rules, and checks against a reference list of the
writes taken that each is made once, in order, in the first cycle without a
read. Only the queue count is reset. Queued words and RAM contents are not.

Keyhash
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``slot_i``
     - from ingress: ``slot_t``, cycle S
     - the request key
   * - ``set_o``
     - to tagpipe: ``set_sel_t``, cycle S+1
     - set index of the request, for the tag RAM read
   * - ``key_info_o``
     - to tagpipe, sketch: ``key_info_t``, cycle S+2
     - the slot again with set, address, format, check result and the four
       sketch counter indices in the tenant's region
   * - ``victim_key_i``
     - from tagpipe: ``victim_key_t``, cycle S+3
     - victim key for the admission compare
   * - ``victim_idx_o``
     - to sketch: ``victim_idx_t``, cycle S+5
     - victim counter indices in the region of the victim table's owner
   * - ``desc_i``, ``tenant_cfg_i``
     - from csr
     - descriptors and tenant configuration

The set hash is the fifth H3 matrix of the 34-bit key, taken modulo the number
of sets. Sketch counter indices follow the Interface specification, section
Admission and replacement, and their sum wraps at 16K counters. The row address (base plus row, in 256-byte units) wraps at 32 bits. The
limits on region registers and owners are those of the interface specification
(section Admission and replacement). The checks give ``KH_DISABLED``,
``KH_WRONG_OWNER`` and ``KH_ROW_RANGE`` in that priority. The victim path
takes two stages like the request, and reads the owner's region one cycle
after its descriptor to keep both muxes out of the cycle with the add.

Tagpipe
~~~~~~~

Tagpipe owns the tag key RAM (one word of 16 keys per set) and the way state
in flops: valid, dirty, a 2-bit RRPV and a reserved bit per way. Valid,
dirty and reserved bits reset to zero.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``mshr_match_i``
     - from mshr: ``mshr_match_t``, cycle S+1
     - an open MSHR holds the slot's key
   * - ``wb_match_i``
     - from wbuf: ``wb_match_t``, cycle S+1
     - a write-back entry (not superseded) holds the key, the key is
       poisoned, or a write of the key awaits B
   * - ``retire_i``, ``retire_ack_o``
     - from and to mshr: ``retire_t`` at S, ``retire_ack_t`` at S+3
     - the retirement taken in this slot and its outcome
   * - ``mshr_cmd_o``
     - to mshr: ``mshr_cmd_t``, cycle S+3
     - release the reservation, allocate or merge
   * - ``da_req_o``, ``da_ret_o``, ``da_maint_o``
     - to dataarr: ``da_op_t``, cycle S+3
     - the request's operation, the retirement's victim read or fill write,
       and the walk step's read. A retirement may queue two operations (a
       victim read before its fill write), so ``da_ret_o`` is a pair
   * - ``wb_alloc_o``
     - to wbuf: ``wb_alloc_t``, cycle S+3
     - at most one write-back entry per slot
   * - ``wb_forward_o``
     - to wbuf: ``wb_forward_t``
     - an MSHR is allocated from the entry
   * - ``wb_free_i``, ``wb_free_id_i``
     - from wbuf: per-tenant bit and ``wb_id_t``
     - an entry the tenant may take, and which
   * - ``admit_req_o``
     - to sketch: ``admit_req_t``, cycle S+3
     - admission compare for a miss
   * - ``victim_key_o``
     - to keyhash: ``victim_key_t``, cycle S+3
     - the victim key of the miss
   * - ``done_o``
     - to egress: ``rsp_done_t``, cycle S+3
     - DECERR and POISON completions decided here
   * - ``maint_step_i``, ``maint_ack_o``
     - from and to maint: ``maint_step_t``, ``maint_step_ack_t``
     - the set and scope of a walk step, and whether the set must be visited
       again
   * - ``effect_o``
     - to maint: ``effect_t``
     - requests that took effect at the decision (DECERR and POISON)
   * - ``ctr_hit_o``, ``ctr_miss_o``, ``ctr_decerr_o``
     - to csr: per-tenant bit
     - hit, miss and DECERR pulses

Mshr
~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``fill_req_o`` with ``fill_ready_i``
     - to axim: ``fill_req_t``, valid and ready
     - a fill to send as AR, once any write it waits for has its B
   * - ``fill_beat_i``
     - from axim: ``fill_beat_t``
     - an R beat, always taken
   * - ``fwd_beat_i``
     - from wbuf: ``fwd_beat_t``
     - a beat copied from a write-back entry, always taken
   * - ``write_done_i``
     - from wbuf: ``write_done_t``
     - a write's B, with its error, releases fills waiting on it. An MSHR
       copied from a write-back entry never waits on it
   * - ``admit_i``
     - from sketch: ``admit_t``
     - the admission result of an MSHR
   * - ``acc_o``, ``acc_ready_i``, ``acc_i``
     - to and from gradacc: ``acc_in_t`` and ``acc_out_t``
     - replay of updates through gradacc
   * - ``rsp_beat_o`` with ``rsp_beat_ready_i``
     - to egress: ``rsp_beat_t``
     - replay of lookups into their response rows
   * - ``pay_rd_o``, ``pay_rd_ready_i``, ``pay_data_i``
     - to and from egress
     - payload beats of replayed updates
   * - ``done_o``
     - to egress: ``rsp_done_t``
     - completion of a replayed update, or POISON of a failed fill
   * - ``fill_final_o``, ``fill_rd_i``, ``fill_data_o``
     - to and from dataarr
     - copy of a final fill buffer into its way or into a write-back entry
   * - ``effect_o``
     - to maint: ``effect_t``
     - waiters of a retired MSHR, counted per tenant and epoch

The fill buffer has four beat banks of one single-port RAM each. In each
cycle a bank serves one access, in this order: a copy read by dataarr (which
cannot wait), a write from the write pool, a write arriving this cycle (R
beat, forwarded beat, gradacc result), a copy read into a write-back entry,
and a replay read. A write whose bank is taken waits in the eight-entry write
pool. Two pool entries are kept for the writes that cannot wait, one R beat
and one forwarded beat in a cycle. The replay sends an update beat to gradacc
only while the rest of the pool can take every result in gradacc and this
one, so results applied on the way in are counted like replayed ones.

The replay is a pipeline with an in-order beat queue of eight entries. Its
issue stage takes one waiter at a time, in merge order for an MSHR, and puts
one beat a cycle into the queue. A beat's row comes
from one of three places:

.. list-table::
   :header-rows: 1

   * - Source
     - When
   * - the R beat itself
     - the beat arrives for an MSHR whose allocating request has not been
       replayed, the fill has not failed and the queue has room. For an update
       the beat is not written raw, and the result is its first write. For a
       lookup the beat is also written raw, and the lookup takes beats in beat
       order only, up to the first beat it misses. Such a beat takes no
       chain. Beats forwarded from a
       write-back entry are always written raw, so a poisoned forward fails the
       fill before any result of it is written
   * - an earlier result of the same MSHR and beat
     - an update of the same MSHR and beat is in the queue or in gradacc and
       is the newest such update (the beat's chain). The queue entry takes the
       result as it leaves gradacc, matched by its response row id
   * - a fill-buffer read
     - otherwise, once no result of the same MSHR and beat is waiting to be
       written

Each beat index has one chain register, naming the newest replayed update of
that beat whose result has not left gradacc. An update takes the chain only
when the chain is free, already names its MSHR, or is freed in the same
cycle, so two MSHRs never share it. In the cycle in which the chain's result
leaves gradacc no waiter of that MSHR and beat can issue, because the chain no
longer offers the result and the scoreboard bit is still set, so the waiter
reads the buffer after the result has landed. A result
whose chain has since passed to a newer update of the same MSHR is not
written, so at most one result of an MSHR and beat is ever waiting to be
written and the scoreboard needs one bit for each. A lookup beat that follows
an update of the same beat takes the result in the same way. An MSHR stays
busy, and its row is not copied out, while it has a waiter left, a waiter in
the issue stage, a beat in the queue or a result in flight.

The retirement does not wait for the replay, so an MSHR can be retired while
it is busy, and a dropped outcome has no copy to wait for. The MSHR is freed,
whatever the outcome, only once it is no longer busy, so its id is never
reused while a queue entry, a chain register or a scoreboard bit still names
it. A dropped allocating lookup stays in the waiter list and replays from
it, so its MSHR stays busy until its replayed beats have left the queue.

A waiter is linked behind the tail in the cycle its merge command arrives.
If in the same cycle the last waiter of that list leaves it (the allocating
lookup is unlinked as its last R beat is taken, or the last waiter is popped),
the merged waiter becomes the head and the link write into the departing
waiter's row is skipped. The list then holds exactly the merged waiter, and
it is answered like any other.

An R beat of an allocating update that cannot enter the queue is written raw,
and the update then replays that beat from the buffer like any later waiter,
skipping the beats applied on the way in. An update whose beats were all
applied completes when it is taken from the waiter list, after every result
has landed.

A lookup's beats taken on the way in go to egress as they reach the queue
head, whether or not its later beats have arrived. A memory that pauses the
burst or interleaves other IDs into it therefore never stops the queue head,
and other MSHRs' beats keep flowing behind it. When the last beat is taken
the lookup is unlinked from the waiter list in that cycle and completes with
that beat from the queue, since its response row may be reused as soon as
the response has left. If one of its beats cannot be taken (the queue is
full, or the beat carries an R error), it takes no later beat of that fill.
The beats already in its response row stay there, and once the fill is
complete the lookup replays only the beats it missed, in beat order, or it
fails with the fill. Egress sends a POISON lookup whose row is not complete
as zeros.

An R error fails the fill as before. Results already in flight for it still
land, dropped lookup beats leave the queue, and only then are the waiters
answered with POISON and the MSHR freed.

The issue stage stays on one MSHR for up to eight waiters before it moves
round robin to the next. With the chain, waiters of one MSHR then follow each
other at the issue rate of one beat a cycle, one waiter every four cycles,
whether the waiter before is a lookup or an update. It stays only while no
MSHR of another tenant has a complete fill with waiters ready. Otherwise it
moves round robin after each waiter, so once a tenant's fill is complete, at
most one more waiter of each MSHR of the other tenants is popped ahead of its
waiters. The two waiters already popped when the fill completes, one issuing
and one in the hand-off register, also go ahead. The replay term of section
Isolation between tenants of the interface specification counts both kinds. Taking them back would need a second write into the list
heads, and filling the hand-off register only after the last beat of the
issuing waiter would leave a gap after every waiter.
The limit of eight keeps one MSHR with a long merge list from holding the
replay for more than 32 cycles at a time while one tenant alone has waiters
ready. Gradacc taking dataarr beats first, a lookup beat refused by egress
or a payload read refused by egress stop the queue head, and the issue stage
stops when the queue is full.

Dataarr
~~~~~~~

Dataarr has four banks, one per value of the low two set bits, each with an
in-order queue of 16 entries. A row occupies four consecutive words of its
bank, one per beat, at ``((set >> 2) * 16 + way) * 4 + beat``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``slot_i``
     - from ingress: ``slot_t``, cycle S
     - marks the slots that move a payload into egress
   * - ``req_i``, ``ret_i``, ``maint_i``
     - from tagpipe: ``da_op_t``, cycle S+3
     - the slot's operations, queued as retirement, request, walk step
   * - ``bank_room_o``
     - to ingress: bit
     - every bank has at least three free entries, or at least six while a
       slot of the last three cycles has not delivered its operations
   * - ``rsp_beat_o``
     - to egress: ``rsp_beat_t``
     - lookup hit beats, never refused
   * - ``done_o``
     - to egress: ``rsp_done_t``
     - a lookup completes in the cycle of its beat 3 with the row status. An
       update completes after its write has landed
   * - ``pay_rd_o``, ``pay_data_i``
     - to egress: ``pay_rd_t``, data one cycle later
     - payload beats for update hits, never refused
   * - ``acc_o``, ``acc_i``
     - to gradacc: ``acc_in_t``, from gradacc: ``acc_out_t``
     - update hits, always taken by gradacc
   * - ``fill_final_i``, ``fill_rd_o``, ``fill_data_i``
     - from mshr: per-MSHR bit, to mshr: ``fill_rd_t``, data one cycle later
     - a fill write waits until its buffer is final, then reads it
   * - ``wb_beat_o``
     - to wbuf: ``wb_beat_t``
     - victim and flush reads into write-back entries
   * - ``err_o``
     - to csr: ``err_evt_t``
     - one event per row operation that read an uncorrectable word
   * - ``corrected_o``
     - to csr: 0 to 32 per cycle
     - corrected words
   * - ``effect_o``
     - to maint: ``effect_t``
     - hit operations that completed

A slot needs at most three queue entries. An update hit forwards when every
older live entry of its row in the bank queue is an update placeholder and
the newest of them was the last dataarr update to use gradacc. Its write
lands in the four cycles after its last gradacc result, and poison on any
beat suppresses the whole write. Only the operation that read the
uncorrectable word logs it. On an idle bank a lookup queued in S+3 sends its
first beat to egress three cycles later. An egress stream whose first access
would fall in S+1 of a payload-moving slot is delayed one cycle.

Gradacc
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``da_i``
     - from dataarr: ``acc_in_t``
     - taken in every cycle in which it is valid
   * - ``mshr_i``, ``mshr_ready_o``
     - from mshr: ``acc_in_t``, ready to mshr, combinational
     - taken when ``da_i`` is idle, except in reset and the first cycle after
   * - ``acc_o``
     - to dataarr and mshr: ``acc_out_t``
     - the result, ``AccLatency`` (3) cycles after its beat, with its source

The three stages are unpack, compare and align, then add and leading-zero
count, then normalise, round and pack. The Gradient accumulator page gives
the arithmetic and the forwarding store.

Mshr beats are R beats of an allocating update on their way into the fill
buffer, or beats replayed from the buffer. Mshr does its own forwarding
between waiters of one MSHR, by taking a result from ``acc_o`` with the
response row id of the update before. In an all-miss update stream gradacc
takes 0.9 beats a cycle from mshr.

Egress
~~~~~~

Egress owns the response buffer of ``NumRespRows`` rows in four beat banks,
the per-tenant completion-order lists and the response port.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``rsp_can_take_o``, ``rsp_free_rid_o``
     - to ingress: per-tenant bit, ``rid_t``
     - a row within the tenant's quota, and the lowest free row
   * - ``rsp_take_i``
     - from ingress: ``rsp_take_t``, cycle S-1
     - the row is taken, with tenant, tag and opcode
   * - ``pay_wr_i``
     - from ingress: ``beat_wr_t``, cycles S+1 to S+4
     - payload move
   * - ``da_beat_i``
     - from dataarr: ``rsp_beat_t``
     - hit beats, never refused
   * - ``da_pay_rd_i``, ``da_pay_data_o``
     - from dataarr: ``pay_rd_t``, data one cycle later
     - payload reads of update hits, never refused
   * - ``mshr_beat_i``, ``mshr_beat_ready_o``
     - from mshr: ``rsp_beat_t``, with ready
     - replayed lookup beats
   * - ``mshr_pay_rd_i``, ``mshr_pay_rd_ready_o``, ``mshr_pay_data_o``
     - from mshr: ``pay_rd_t``, with ready, data one cycle later
     - payload reads of replayed updates
   * - ``tp_done_i``, ``da_done_i``, ``mshr_done_i``
     - from tagpipe, dataarr and mshr: ``rsp_done_t``
     - completions, queued in that order within one cycle
   * - ``tenant_cfg_i``
     - from csr
     - response quotas

A row is allocated at issue and freed after its last beat leaves the port.
The bank priority is payload move, dataarr, port reads, mshr. The next
response is a completed one, chosen by round robin among tenants that hold a
credit. A dataarr hit cuts through only at its beat 0, only while the port
engine is free, its tenant holds a credit and no tenant has a completed
response waiting with a credit. Otherwise its beats are stored and it is
queued at completion. If the port stalls in the middle of a cut-through
response, the remaining beats come from the banks. A credit is spent when
egress starts a response.

Mshr beats of a lookup can arrive well before its completion, and a lookup
whose fill fails can complete with POISON while only some of its beats are
stored. A lookup that completes with any beat missing is sent as four zero
beats. One that completes OKAY always has all four.

Wbuf
~~~~

Wbuf holds 16 write-back entries of four beats, the outstanding-write tracker
and the poison store (section Row states and ordering).

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``alloc_i``
     - from tagpipe: ``wb_alloc_t``
     - new entry, filled from dataarr beats or from an MSHR's buffer
   * - ``forward_i``
     - from tagpipe: ``wb_forward_t``
     - an MSHR is allocated from the entry, which forwards its row to that
       MSHR and keeps matching
   * - ``write_req_o`` with ``write_ready_i``
     - to axim: ``write_req_t``
     - a write to send as AW once every older write of its key has its B
   * - ``write_next_i``
     - from axim: ``write_next_t``
     - the tracker whose W beats axim takes next, and the one after it
   * - ``write_beat_o`` with ``write_beat_ready_i``
     - to axim: ``write_beat_t``
     - W beats, in AW order
   * - ``write_resp_i``
     - from axim: ``write_done_t``
     - B, with its error
   * - ``write_done_o``
     - to mshr and maint: ``write_done_t``
     - a write is complete, with its error
   * - ``fwd_beat_o``
     - to mshr: ``fwd_beat_t``
     - forwarded beats
   * - ``match_o``
     - to tagpipe: ``wb_match_t``
     - the key probe of the slot
   * - ``trk_busy_o``
     - to maint: per-tracker bit
     - the tracker entry holds a write
   * - ``poison_mark_i``, ``poison_clear_i``
     - from csr: ``poison_clear_t``
     - a poison clear written, and the same clear done

The poison store keeps a mark bit per entry and place, a mark per table for
the all place, and one marked table per tenant place. A lift removes the
entries and table poison marked by its place in the cycle it arrives.

Axim
~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``fill_req_i``, ``fill_ready_o``
     - from mshr: ``fill_req_t``, valid and ready
     - a fill to send as AR
   * - ``fill_beat_o``
     - to mshr: ``fill_beat_t``
     - an R beat, with ``error`` set for SLVERR or DECERR
   * - ``write_req_i``, ``write_ready_o``
     - from wbuf: ``write_req_t``, valid and ready
     - a write to send as AW, charged to the tenant it names
   * - ``write_next_o``
     - to wbuf: ``write_next_t``
     - the tracker whose W beats axim takes next, and the one after it, in
       AW order
   * - ``write_beat_i``, ``write_beat_ready_o``
     - from wbuf: ``write_beat_t``, valid and ready
     - W beats
   * - ``write_resp_o``
     - to wbuf: ``write_done_t``
     - B, with ``error`` set for SLVERR or DECERR
   * - ``ctr_wb_row_o``
     - to csr: per-tenant bit
     - one written row at its AW handshake with the AW register slice
   * - ``tenant_cfg_i``
     - from csr
     - the tenant weights

Sketch
~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``key_info_i``
     - from keyhash: ``key_info_t``, cycle S+2
     - the key's counter indices
   * - ``admit_req_i``
     - from tagpipe: ``admit_req_t``, cycle S+3
     - a miss, with ``free_way`` and ``has_victim``
   * - ``victim_idx_i``
     - from keyhash: ``victim_idx_t``, cycle S+5
     - the victim's counter indices
   * - ``admit_o``
     - to mshr: ``admit_t``, cycle S+5 or S+7
     - the admission result
   * - ``ctr_admit_o``, ``ctr_reject_o``
     - to csr: per-tenant bit
     - one pulse with each result
   * - ``tenant_cfg_i``
     - from csr
     - regions and aging windows

A lookup reads its key's words in S+2, computes the conservative update in
S+3 and writes from S+4. The answer skips the victim read when a way is free
or there is no victim. Each tenant counts its lookups and, at its window,
flips its epoch and queues a sweep. A word read with a stale epoch is used
halved, and any write of it stores the halved value with the new epoch. The
sweeper halves stale words in free bank cycles, and its write is dropped if a
lookup wrote that word since the sweeper read it. The first sweep starts only
after the clear pass that follows reset (section Reset).

Maint
~~~~~

Maint takes commands from csr, keeps one waiting command per tenant and one
for all, and claims the set walk for a command whose wait has ended. It
counts accepted requests per tenant and epoch from ``accept_o`` and counts
them down from every unit's ``effect_o``. A command flips the epoch of the
tenants in its scope and waits for the old epoch's count to reach zero. At
the end of the walk it takes the set of busy trackers from ``trk_busy_i`` and
waits for ``write_done_i`` of each.

Csr
~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``desc_o``, ``tenant_cfg_o``
     - to every unit: 64 ``descriptor_t``, one ``tenant_cfg_t`` per tenant
     - descriptors and tenant configuration
   * - ``maint_cmd_o``
     - to maint: ``maint_cmd_t``
     - an accepted command or poison clear, in the cycle after its last
       access cycle
   * - ``maint_busy_i``, ``maint_walk_i``, ``maint_done_i``
     - from maint: per place, bit, per place
     - place busy, walk running, place done
   * - ``poison_mark_o``
     - to wbuf: ``poison_clear_t``
     - a poison clear, in the cycle after its last access cycle
   * - ``poison_clear_o``
     - to wbuf: ``poison_clear_t``
     - a poison clear whose invalidate is done
   * - ``ctr_inc_i``
     - per counter and tenant, gathered in the core
     - counter events. A write-back row adds 256
   * - ``err_i``
     - ``err_evt_t`` per source
     - error events
   * - ``ecc_corrected_i``
     - from dataarr
     - corrected words this cycle

Csr holds the register map of the interface specification. Its APB port
(``bzt_apb_port``, shared with the register files of the pooling and
Adagrad engines) takes the address, direction, write data and strobes of a
transfer into registers in the setup cycle, so no APB input reaches its
state. In the first access
cycle it computes the read data, ``PSLVERR`` and any refusal from those
registers into the output flops, and in the second it raises ``pready_o``
and makes the write. A place counts as busy for two cycles after its command
has left, until maint shows it on ``maint_busy_i``, so a second command
cannot slip in behind the first.

The tenant configuration registers sit in ``bzt_csr_tenants``, and the
counters, the error log, ``ECC_CORRECTED``, ``IRQ_STATUS``, ``IRQ_ENABLE``
and ``MAINT_DONE`` sit in ``bzt_csr_events``. Each takes the registered
address, the write data and the write of the second access cycle from csr,
and returns read data that is zero outside its own registers, which csr
merges with its own.

A write to ``POISON_CLEAR`` is checked like a command and sent as an
invalidate, table scope in the owner's place or scope all. csr marks the
place as holding a clear, keeps the table and sends the clear on
``poison_mark_o``. When ``maint_done_i`` shows that place, the clear is sent
on ``poison_clear_o`` in the next cycle, with the place and the table or with
``all``. A done of a place that holds no clear sends
nothing. Clears of several places that finish in one cycle are sent one a
cycle, lowest place first (the all place last), and a place whose clear is
still waiting counts as busy, so its table cannot be overwritten.
