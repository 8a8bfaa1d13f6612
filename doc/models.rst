Protocol models
===============

The row-state protocol and the slot pipeline that drives it are model-checked with Murphi (the rumur checker) before the tagpipe, mshr and wbuf RTL is written. Each model sits in ``model/`` and runs with ``make model``. The target translates it with ``rumur``, compiles the result with ``cc -O2 -mcx16`` and runs the checker. No extra rumur options are needed, and the checker uses every core. A model fails the target on any assertion, invariant or deadlock.

Every fix described below is a constant at the top of its model (``FIX_...``). Set one to ``false`` and run the model to reproduce the fault that the fix removes. The checked models keep every fix on.

Row-state model
---------------

``model/row_state.m`` models the messages between the tag pipeline, the MSHRs, the write-back entries, the outstanding-write tracker and HBM. Each pipeline decision is one atomic step, in the order of the decision table. Each of the following is also a step of its own: an AR issue, HBM serving an AR (R is OKAY or SLVERR), a victim read completing into its write-back entry, an MSHR copying from an entry, an AW and its W beats issuing, HBM serving a write (B is OKAY or SLVERR), a write suppressed for an uncorrectable word, a retirement, a flush of the dirty row, an uncorrectable word appearing in the resident row, and software clearing a poisoned key or table. HBM serves any outstanding read or write in any order. An R or a B for an entry that is not waiting for it fails an assertion, and so does a request that matches a write-back entry whose forward copy is still running.

.. list-table:: Row-state model sizes
   :header-rows: 1

   * - item
     - size
   * - tenants
     - 1
   * - sets x ways
     - 1 x 1
   * - keys
     - 2
   * - row values
     - 0 to 1 (an update adds 1 modulo 2)
   * - MSHRs
     - 2
   * - response rows (waiters in flight)
     - 2
   * - write-back entries
     - 2
   * - tracker entries
     - 2
   * - poison store share
     - 1
   * - uncorrectable words injected
     - 1 per run

A ghost value per key follows the updates in acceptance order. Each lookup records the ghost value when it is accepted, and every OKAY lookup response is compared with it. An update dropped with POISON is taken out of the ghost value. POISON is given only for a fill error, an uncorrectable word or a poisoned key, and an OKAY response must never carry data that passed through an uncorrectable word.

A write-back entry is live (it matches its key) from its placement until its last W beat is sent or a newer entry of its key is placed. An MSHR allocated from an entry holds the entry only for its forward copy, so the entry stays live beside that MSHR, and beside the row if the MSHR places it. A live entry therefore shares its key with the resident way or an open MSHR, and the decision order (open MSHR, poisoned key, resident way, write-back entry) always picks the newest copy. The invariants are:

- a key is never both resident and in an open MSHR, and an open MSHR shares its key with a live entry only if the MSHR was allocated from that entry;
- a key has at most one live write-back entry;
- a key that has an unsent write-back entry, no resident row and no open MSHR has a live entry, so a request to it is answered from the write-back buffer;
- no MSHR waits to send an AR while a write-back entry of its key is unsent;
- the victim way is reserved by at most one MSHR, and only while that MSHR is open;
- the tracker holds at most one write per key;
- HBM never holds a read and a write of one key at the same time;
- the response rows in use equal the waiters held by MSHRs.

Progress is checked by letting the host stop issuing at any point. While it is stopped, every rule moves an entry or a message forward, and the host resumes only when the block is idle. A state from which the block cannot drain is therefore reported as a deadlock. A rumur ``liveness`` property that every accepted request is answered was also written, but its check had not finished after 300 s at this size, so the drain check replaces it.

The model leaves out the following: more than one tenant (quotas, DRR and per-tenant isolation), more than one way, row values beyond modulo 2 (two lost updates cancel), DECERR responses, the time between HBM serving a transaction and its response (the order between transactions is kept), invalidate, and the flush completion rule. The sketch is an arbitrary admit choice at retirement.

Slot pipeline model
-------------------

``model/slot_pipe.m`` steps the slot pipeline one clock at a time. A slot lasts four cycles. At its first cycle the retirement, if any, takes effect, and then the request reads the tags, the MSHR match, the write-back match and the poison store and is decided. The decision's bank operations are queued at once, and its tag, MSHR and write-back changes are written in the slot's fourth cycle. The next slot starts no earlier than the cycle after. A slot starts for a request, for a retirement or for both, and a request issues only with a free response row, a free MSHR and room in the bank queue for four operations.

When a fill arrives, the MSHR's first waiter (the request that allocated it) may be served in the same step, as the RTL does with the R beats on their way into the fill buffer, or left for the replay, as when the replay queue has no room. Both choices are explored.

A retirement can take effect while waiters that merged before it still wait for the replay. An MSHR allocated while such a closed MSHR of its key is valid holds its AR, the POISON answers of a cancelled AR, and its copy from a write-back entry until the closed MSHR is freed. Every answer from an MSHR asserts that no older MSHR of the row still holds waiters, which checks per-row response order across MSHRs.

The data bank has one in-order queue. An update hit queues its read and a placeholder for its write. The placeholder blocks the queue until gradacc's result for it arrives, three cycles after its input. A following update to a row with an update still pending takes that update's result from gradacc instead of reading the bank. A retirement queues the victim read ahead of the fill write, and the fill write waits until every waiter merged before the retirement has been replayed. The bank, HBM and the MSHR replay are free-running events, so their latencies are arbitrary.

.. list-table:: Slot pipeline model sizes
   :header-rows: 1

   * - item
     - size
   * - keys
     - 2, sharing one way and one data row
   * - row values
     - 0 to 1
   * - MSHRs
     - 2
   * - response rows
     - 2
   * - bank queue
     - 6 operations
   * - update records in gradacc
     - 2
   * - write-back entries
     - 1, written to HBM in one step
   * - uncorrectable words injected
     - 1 per run

The data checks, the drain check and the write-back entry invariants are those of the row-state model, with the ghost taint carried through gradacc. A slot that matched the entry at its read stage counts as holding it until its write stage allocates the MSHR. The model leaves out: rows other than the one data row (so operations passing a placeholder are not exercised), the tracker and B responses, R errors, the response port (response order is checked only between MSHRs of one row), maintenance and the sketch (admission is an arbitrary choice). Gradacc is modeled only for update hits, and an MSHR replays one waiter per step, so the chaining of waiters of one MSHR through gradacc results, the partial service of a first waiter whose later beats are written raw, and R errors after some beats were served are not modeled. Serving the first waiter with the fill did not change the number of states, because it is one of the orders in which the earlier model already let the fill and the first replay step happen.

Results
-------

The runs below were made with ``make model`` on 8 cores with no other job
running, 121 s in all. On 2 cores shared with other jobs the row-state model
took 473 s.

.. list-table:: Model runs (``make model``, 8 cores)
   :header-rows: 1

   * - model
     - states
     - rules fired
     - run time
     - result
   * - row_state
     - 8,400,368
     - 50,520,216
     - 90 s
     - no error
   * - slot_pipe
     - 2,954,818
     - 15,459,868
     - 11 s
     - no error

With each fix turned off the models fail as follows. Each trace lists only the steps that matter.

.. list-table:: Counterexamples
   :header-rows: 1

   * - fix off
     - check that fails
     - trace
   * - ``FIX_HOLD_AR`` (row-state)
     - HBM holds a read and a write of one key
     - Update K1 misses and is not admitted, so its row goes to a write-back entry. Its AW and W issue. A lookup of K1 misses everywhere and its AR issues while the write is outstanding.
   * - ``FIX_SUPERSEDE_OLDER`` (row-state)
     - one non-superseded entry per key
     - Lookup K0 misses and K0 is installed. Update K0 hits, and a flush copies K0 into entry 1. Update K0 hits again, and a second flush copies K0 into entry 2. Both entries match K0, and the first one is stale.
   * - ``FIX_CANCEL_HELD`` (row-state)
     - lookup data
     - Update K1 is not admitted and is written back. Lookup K1 misses and its AR is held behind the write. B returns SLVERR, the AR is released and returns the stale HBM copy as OKAY.
   * - ``FIX_COPY_POISON`` (row-state)
     - no uncorrectable data as OKAY
     - Lookup, lookup and update of K1 merge into one MSHR, and K1 is installed dirty. Lookup K0 misses. An uncorrectable word appears in K1's row, and K0's retirement evicts K1 into an entry. Lookup K1 allocates an MSHR from that entry. The copy brings the bad row into the fill buffer and the lookup returns OKAY.
   * - ``FIX_CLEAR_DROPS_CLEAN`` (row-state)
     - lookup data
     - Update K0 misses and K0 is installed dirty. A flush copies K0 and leaves it clean. The flush's write gets SLVERR and K0 is poisoned. Software clears the record, and the resident copy would now return the newer value. A miss on K1 evicts clean K0 and drops it, and the next lookup of K0 returns HBM's older copy.
   * - ``FIX_KEEP_LIVE`` (row-state)
     - unsent entry answers its key
     - Update K1 misses and is not admitted, so its changed row goes to a write-back entry. Lookup K1 allocates an MSHR from the entry, which marks the entry superseded. The copy completes and the row is not admitted. The entry has not sent its W beats but matches nothing, so the next request to K1 misses and waits for the write's B.
   * - ``FIX_PLACEHOLDER`` (slot)
     - lookup data
     - K0 is resident. Update K0 and lookup K0 issue in consecutive slots. The update's read, then the lookup's read, are served before the update's write is queued, so the lookup misses the update.
   * - ``FIX_FORWARD_FLAG`` (slot)
     - no lost data as OKAY
     - K0 is resident with an uncorrectable word. Update U1 reads it and is dropped. Update U2, one slot later, takes U1's forwarded result and writes it with good check bits. A lookup of K0 returns it as OKAY.
   * - ``FIX_HOLD_FILL`` (slot)
     - lookup data
     - Update K1 misses. The fill returns and the retirement installs K1. The fill write is served before the update is replayed, so a lookup of K1 that hits reads the row without the update.
   * - ``FIX_CLOSE_MERGE`` (slot)
     - one live place
     - Lookup K0 misses, the fill returns and the retirement installs K0. The retired MSHR still matches K0 while K0 is resident.
   * - ``FIX_CLAIM_AT_READ`` (slot)
     - matched entry still held at the write stage
     - Update K0 misses and reserves the way. Update K1 misses with no way, so at retirement its changed row is copied into the write-back entry. Lookup K1 matches the entry at the read stage. The entry is written to HBM and freed before the slot's write stage allocates the MSHR, which then waits on a free entry forever.
   * - none, found while writing (slot)
     - forwarding source still held
     - K1 is resident. Update U1 hits and reads the bank. Update U2 is decided in the cycle where U1's result leaves gradacc, and U1's write is served before U2 takes the result, so U2 has nothing to forward.
   * - ``FIX_KEEP_LIVE`` (slot)
     - unsent entry answers its key
     - Update K1 misses and K1 is installed dirty. Lookup K0 misses, and its retirement evicts K1 into the write-back entry. Lookup K1 matches the entry in that slot, copies the row and is dropped for want of a way. The entry is unsent and superseded, so no place answers K1.
   * - ``FIX_HOLD_COPY`` (slot)
     - a newer MSHR of a row answers before an older one
     - K1 is resident and dirty. Update K0 has no way, so its changed row goes to the write-back entry. Lookup L1 of K0 copies from the entry, and its MSHR retires as a drop (the dirty victim finds the entry taken) before L1 is replayed. Lookup L2 of K0 matches the entry, which is still live, copies it into a second MSHR and is answered before L1.
   * - ``FIX_POISON_AT_AR`` (slot)
     - lookup data
     - K1 is resident and dirty. K0's retirement evicts K1, and an uncorrectable word appears before the victim read. Lookup K1 copies from the entry and fails. The next lookup of K1 misses at its read stage. The entry's write is suppressed and K1 is poisoned before that slot's write stage allocates the MSHR, so no held AR is cancelled, and the AR returns the old HBM copy as OKAY.

Rules decided while writing the models
--------------------------------------

The models passed only with the rules below. Each is stated in the
Microarchitecture, section Row states and ordering, unless another section is
named, and the Interface specification gives what the ports show of it.

#. The order of decisions, and POISON for a request that matches an MSHR
   whose fill has failed.
#. A victim way reserved by one MSHR at most, and the allocation of a row
   whose reserved way is still invalid at retirement.
#. The hold of an AR, or of a second AW, of a key behind an outstanding write
   of that key.
#. The cancel of a waiting MSHR when its key is poisoned, carried in the RTL
   by the completions of the key's writes.
#. A fill error for an MSHR that copies from a write-back entry holding an
   uncorrectable word.
#. Older write-back entries of a key superseded when the key is placed in a
   new entry.
#. A write-back entry matched at a slot's read stage, held for its forward
   copy.
#. A write-back entry that keeps matching its key after an MSHR is allocated
   from it, until its last W beat is sent or a newer entry of the key is
   placed.
#. The answers of an MSHR allocated while a closed MSHR of its key is valid,
   held until that MSHR is freed, as its AR is. The model holds the forward
   copy, and the RTL lets the copy run and holds the replay, which gives the
   same order of answers.
#. A flushed row kept resident beside its write-back entry, with the tag hit
   decided first.
#. A retirement that waits with its MSHR open for a write-back entry.
#. Merging closed at retirement, and the dirty bit set by every update merged
   before it.
#. The copy made at retirement, released only once every earlier waiter has
   been replayed.
#. The placeholder of an update hit in the bank queue, and a retirement's
   operations queued ahead of the request's.
#. The forwarded result of a pending update, kept until the following update
   has taken it (Gradient accumulator, section Forwarding).
#. The uncorrectable flag carried by a forwarded result (Gradient
   accumulator, section Forwarding).
#. Room in every bank queue for a slot's operations before the slot starts
   (Microarchitecture, section Dataarr).
#. A clear of a poisoned key or table that drops clean resident copies and
   lifts only the poison recorded before it. The model takes a clear only
   while no write of the key is pending, which stands in for the RTL's marks.
#. A share of the poison store per tenant (one key at the model size), with
   the whole table poisoned when it is full.

Directed tests from the models
------------------------------

K0 and K1 are two rows of one table that map to the same set, in a configuration with one way in the tenant's mask. Every test checks the memory image after a final flush.

.. list-table:: Directed tests from the models
   :header-rows: 1

   * - test
     - stimulus at the ports
     - expected
   * - ``top_writeback_then_miss_lookup``
     - Update K1 with a sketch that rejects K1, so its changed row is written back. Hold the write's B for 400 cycles. Look up K1.
     - No AR for K1 until the B. The lookup returns K1 with the update.
   * - ``top_flush_update_flush``
     - Update K0 (miss, installed dirty). Flush the table. Update K0. Flush again, or evict K0 by a miss on K1. Hold both B responses, then look up K0 after a miss on K1 has evicted it.
     - Two writes of K0 in order, old value first. The lookup returns the value with both updates, and HBM ends with it.
   * - ``top_held_fill_write_error``
     - Update K1, rejected, so it is written back. Look up K1 while the write is outstanding. Answer the B with SLVERR.
     - No AR for K1. The lookup returns POISON, K1 is logged, and later lookups of K1 return POISON until the record is cleared.
   * - ``top_wbuf_copy_uncorrectable``
     - Make K0 resident and dirty. Inject a double-bit error into K0's row. Miss on K1 so that K0 is evicted. Look up K0 before K0's write issues.
     - The lookup returns POISON. No write of K0 reaches HBM, and K0 is logged as poisoned.
   * - ``top_poison_clear_clean_copy``
     - Update K1 (installed dirty). Flush, and answer the write's B with SLVERR. Clear K1's record and wait for the clear to complete. Look up K1, miss on K1's set to evict it, and look up K1 again.
     - Both lookups after the clear return HBM's copy (without the update), with status OKAY.
   * - ``top_update_then_lookup``
     - Make K0 resident. Issue update K0 and lookup K0 in consecutive slots.
     - The lookup returns K0 with the update.
   * - ``top_forward_uncorrectable``
     - Make K0 resident. Inject a double-bit error into K0's row. Issue update, update, lookup of K0 in consecutive slots.
     - Both updates return POISON, and the lookup returns POISON. The row is not written.
   * - ``top_miss_update_then_hit``
     - Update K1 (miss, admitted). Look up K1 in the slot right after the retirement, with the replay of the update delayed by a slow payload path.
     - The lookup returns K1 with the update.
   * - ``top_lookup_at_retirement``
     - Look up K0 (miss). Issue lookup K0 in the slot whose retirement installs K0.
     - The second lookup hits the way and returns the fill data. No second MSHR is opened.
   * - ``top_wbuf_match_while_draining``
     - Update K1, rejected, so it is copied into a write-back entry. Look up K1 so that its read stage falls in the cycle where the entry's W beats complete.
     - The lookup returns K1 with the update, and the block drains.
   * - ``top_update_update_back_to_back``
     - Make K0 resident. Issue update, update, lookup of K0 in consecutive slots, with the bank otherwise idle.
     - Both updates return OKAY and the lookup returns K0 with both updates.
   * - ``top_miss_behind_suppressed_write``
     - Make K0 resident and dirty. Inject a double-bit error into K0's row. Miss on K1 to evict K0. Look up K0 twice, the second in the slot where K0's suppressed write is reached.
     - Both lookups return POISON. No AR for K0 is issued.
