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

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size
     - Layout size
   * - Tenants (``NumTenants``)
     - 8
     - 4
   * - Tables
     - 64
     - 64
   * - Sets x ways (``NumSets``)
     - 256 x 16
     - 32 x 16
   * - MSHRs with fill buffers (``NumMshrs``)
     - 64
     - 16
   * - Response rows (``NumRespRows``)
     - 64
     - 16
   * - Write-back entries
     - 16
     - 16
   * - Outstanding-write tracker (``NumTrackers``)
     - 64
     - 16
   * - Poison store
     - 16
     - 16
   * - Request queue per tenant
     - 16
     - 16
   * - Payload rows per tenant
     - 8
     - 8
   * - Sketch
     - 4 x 16K 4-bit counters
     - same

Ids in the package structs are sized for the full build. A smaller build
leaves their upper bits at zero and synthesis removes them. The training and
inference builds come from one core through the ``Training`` parameter. With
it cleared, ingress refuses nothing new but never sees an update (the top has
no opcode port), and gradacc, wbuf, dirty state and the AXI write channels are
not built.

The slot
--------

The tag pipeline starts at most one slot every four cycles. A slot carries a
request, a maintenance walk step or neither, and it always offers the MSHR
retirement that is waiting. ingress owns the slot timer. It starts a slot in
the first cycle allowed by the timer in which a request is eligible, maint
asks for a step or mshr offers a retirement. While requests and maint both
wait, maint gets every second slot.

Cycles are counted from the slot cycle S, in which ``slot_o`` is valid. S is
cycle 2 of the hit path budget in the interface specification.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - S-1
     - ingress picks the tenant by weighted round robin and takes its response
       row and MSHR reservation
   * - S
     - keyhash computes the H3 hashes and reads the descriptor. mshr and wbuf
       compare the key against their entries. tagpipe applies the retirement's
       tag write and way state change
   * - S+1
     - tagpipe reads the tag RAM at the set from keyhash. keyhash checks the
       descriptor, adds the address and the sketch region bases. mshr and wbuf
       answer their key matches
   * - S+2
     - tagpipe compares 16 ways, chooses the victim and decides
   * - S+3
     - decision outputs are registered: the data array operation, the MSHR
       command, the write-back allocation, the sketch request, completions and
       counters. Every way state change of the slot is written by the end of
       this cycle
   * - S+4
     - earliest next slot

The next slot reads tags and way state in S+5, after every change of the
previous slot has been written, so no bypass exists between slots. The
retirement is written in S, before the request of the same slot reads, so the
retirement takes effect first.

Unit interfaces
---------------

Every link below is a registered output of its producer unless it says
otherwise. A struct with a ``valid`` field is a one-cycle event, and the
consumer must take it in that cycle. Links with a ready signal say so.

Ingress
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``slot_o``
     - to keyhash, tagpipe, maint, mshr, wbuf: ``slot_t``
     - the slot of cycle S. ``issue`` is valid when ``req_valid`` is set
   * - ``rsp_take_o``
     - to egress: ``rsp_take_t``, cycle S-1, combinational
     - takes the response row ``rsp_free_rid_i`` for the issued request.
       egress records tenant, tag and opcode of the row
   * - ``rsp_can_take_i``, ``rsp_free_rid_i``
     - from egress: per-tenant bit, ``rid_t``
     - the tenant may take a row now, and the row it will get
   * - ``mshr_reserve_o``
     - to mshr: valid and tenant, cycle S-1, combinational
     - reserves one MSHR for the issued request
   * - ``mshr_can_take_i``
     - from mshr: per-tenant bit
     - the tenant may reserve one more MSHR
   * - ``bank_room_i``
     - from dataarr: bit
     - every bank queue has room for one slot's operations
   * - ``pay_wr_o``
     - to egress: ``beat_wr_t``, cycles S to S+3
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
     - to maint: per-tenant bit
     - a request was accepted this cycle, with the epoch above

The per-tenant request queue holds 16 requests. A credit pulse on
``req_credit_o`` leaves with each issue. The payload buffer holds eight rows
per tenant in four beat banks. A payload credit pulse leaves when the update
issues, because the payload moves out in S to S+3.

Keyhash
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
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

The set hash is the fifth H3 matrix of the 34-bit key, taken modulo the
number of sets. A sketch counter index is the region base in words times 16
plus the H3 hash modulo the region size in counters. The checks give
``KH_DISABLED``, ``KH_WRONG_OWNER`` and ``KH_ROW_RANGE`` in that priority.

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
   * - ``wb_free_i``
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
     - from and to maint
     - the set and scope of a walk step, and whether the set must be visited
       again
   * - ``effect_o``
     - to maint: ``effect_t``
     - requests that took effect at the decision (DECERR and POISON)
   * - ``ctr_o``
     - to csr: hit and miss pulses per tenant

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
     - a write's B, with its error, releases fills waiting on it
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
   * - ``fill_rd_i``, ``fill_data_o``
     - from and to dataarr
     - copy of a final fill buffer into its way or into a write-back entry
   * - ``effect_o``
     - to maint: ``effect_t``
     - waiters of a retired MSHR, counted per tenant and epoch

Dataarr
~~~~~~~

Dataarr has four banks, one per value of the low two set bits, each with an
in-order queue. A row occupies four consecutive words of its bank, one per
beat, at ``((set >> 2) * 16 + way) * 4 + beat``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``req_i``, ``ret_i``, ``maint_i``
     - from tagpipe: ``da_op_t``
     - operations, queued in that order within a slot
   * - ``bank_room_o``
     - to ingress
     - every bank queue has four free entries
   * - ``rsp_beat_o``, ``done_o``
     - to egress
     - lookup hit beats (last beat with the status) and update hit
       completions
   * - ``pay_rd_o``, ``pay_data_i``
     - to and from egress
     - payload beats for update hits, data one cycle later, never refused
   * - ``acc_o``, ``acc_i``
     - to and from gradacc
     - update hits, always accepted by gradacc
   * - ``fill_rd_o``, ``fill_data_i``, ``fill_final_i``
     - to and from mshr
     - fill writes wait until their buffer is final, then read it
   * - ``wb_beat_o``
     - to wbuf: ``beat_wr_t`` with the entry id
     - victim and flush reads into write-back entries
   * - ``err_o``, ``corrected_o``
     - to csr
     - uncorrectable words (per row) and corrected words
   * - ``effect_o``
     - to maint
     - hit operations that completed

Gradacc
~~~~~~~

Gradacc takes one beat a cycle on ``acc_i`` from dataarr, which always has
priority, or from mshr, which sees ``acc_ready_o`` low while dataarr uses the
cycle. Results leave ``AccLatency`` (3) cycles later on ``acc_o`` with their
source. An input with ``forward`` set takes the row beat from the unit's own
result of the same beat produced four cycles earlier, together with its
poison flag.

Egress
~~~~~~

Egress owns the response buffer of ``NumRespRows`` rows in four beat banks,
the per-tenant completion-order queues and the response port. A row is
allocated at issue and freed after its last beat leaves the port. Beats and
completions arrive from dataarr (fixed timing, never refused), from mshr
(with ready) and from tagpipe (completions only).

Wbuf
~~~~

Wbuf holds 16 write-back entries of four beats, the outstanding-write tracker
and the poison store. An entry takes its tracker entry at allocation and keeps
the tracker id until B, so the id names the write from copy-in to B and is
the AXI write ID.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction and type
     - Meaning
   * - ``alloc_i``
     - from tagpipe: ``wb_alloc_t``
     - new entry, filled from dataarr beats or from an MSHR's buffer
   * - ``supersede_i``
     - from tagpipe: valid, ``wb_id_t``, ``mshr_id_t``
     - an MSHR is allocated from the entry, which stops matching and
       forwards its row to that MSHR
   * - ``write_req_o`` with ``write_ready_i``
     - to axim: ``write_req_t``
     - a write to send as AW once every older write of its key has its B
   * - ``write_beat_o`` with ``write_beat_ready_i``
     - to axim: ``write_beat_t``
     - W beats, in AW order
   * - ``write_resp_i``
     - from axim: tracker id and error
     - B
   * - ``write_done_o``
     - to mshr: ``write_done_t``
     - a write is complete, with its error
   * - ``fwd_beat_o``
     - to mshr: ``fwd_beat_t``
     - forwarded beats
   * - ``match_o``
     - to tagpipe: ``wb_match_t``
     - the key probe of the slot
   * - ``drain_o``
     - to maint
     - no entry or tracker entry holds a write older than the mark
       ``drain_mark_i``

Axim
~~~~

Axim keeps one queue per tenant of fills and writes and chooses among
tenants by deficit round robin with a quantum of weight x 256 bytes and a
charge of 256 bytes a row. A write is charged to the tenant named in its
``write_req_t``. ``RREADY`` and ``BREADY`` are high whenever reset is
released. Read IDs are MSHR ids, write IDs are tracker ids.

Sketch
~~~~~~

Sketch takes the key indices from ``key_info_o``, the victim indices from
keyhash's second port and the admission request from tagpipe, and answers
``admit_t`` to mshr within eight cycles of the decision. Lookups increment the
key's counters by conservative update. The four banks hold 1,024 words of 16
counters and an epoch bit.

Maint
~~~~~

Maint takes commands from csr, keeps one waiting command per tenant and one
for all, and claims the set walk for a command whose wait has ended. It
counts accepted requests per tenant and epoch from ``accept_o`` and counts
them down from every unit's ``effect_o``. A command flips the epoch of the
tenants in its scope and waits for the old epoch's count to reach zero.

Csr
~~~

Csr holds the register map of the interface specification, exports
``desc_o`` (64 descriptors) and ``tenant_cfg_o`` (one ``tenant_cfg_t`` per
tenant), counts the events of ``ctr_*`` per tenant and keeps the error log.
