Design review
=============

The architecture was reviewed before any RTL, and again once the protocol models had run. Each row gives a case that failed, its severity, the fix now in the architecture (or the reason for none) and the test or run that covers it. The protocol models are described in the Protocol models page. The model runs listed here have been made. Every test named in the last column is listed in ``dv/tests.txt`` and passes, except where the cell says otherwise, and a case that no test reaches is said so plainly.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 4 30 10 32 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - An update hit and a lookup of the same resident row issue in consecutive slots. The update's write reaches the bank queue after the lookup's read, so the lookup misses the update. The same happens when an update hits a reserved victim just before its MSHR retires.
     - data corruption
     - An update hit queues its read and a placeholder for its write together, and no operation on the same row passes the placeholder. A following update to the row takes gradacc's forwarded result.
     - ``tb_review_rmw`` (update then lookup in consecutive slots, random same-row mixes), ``tb_review_victim`` (update of a reserved victim swept around its retirement), slot pipeline model
   * - 2
     - A dirty row is evicted and its write waits. A lookup copies it from the write-back entry, the row is not admitted and is dropped, and the next lookup's AR overtakes the write at HBM.
     - data corruption
     - An AR is held while its key matches a write in the write-back buffer (superseded entries included) or in the tracker, until that write's B. A second AW of a key waits behind the first.
     - ``tb_review_wbread``, ``tb_model_cases``, ``tb_corner_wb_update`` (update and lookups swept from the eviction to after B), the memory model's overlap check in every test, row-state model
   * - 3
     - A flush finds a dirty row already evicted by traffic, and reports completion before that row's write has reached HBM.
     - data corruption
     - Completion waits for the B of every write in the write-back buffer or the tracker at the end of the walk.
     - ``tb_maint`` (flush under traffic), ``tb_corner_flush_updates`` (flush and invalidate walks while updates evict rows of the walked sets, checked at completion)
   * - 4
     - A dirty row with an uncorrectable word is evicted, its write is suppressed, and the next lookup returns the old HBM copy as OKAY.
     - data corruption
     - A suppressed write, or one answered with an error on B, poisons its key, and requests to the key return POISON until software clears the record.
     - ``tb_data_errors`` (uncorrectable word in each beat of a dirty victim and of a flushed row, then POISON until the clear and memory's copy after it), ``tb_fill_error`` and ``tb_model_cases`` (error on B, poison clear), row-state model
   * - 5
     - One tenant's host withholds response credits, and a flush of another tenant's table waits for the stalled tenant's requests forever.
     - isolation broken, hang
     - Maintenance waits only for requests of tenants in its scope.
     - ``tb_maint`` (flush of one table while another tenant withholds its response credits)
   * - 6
     - Sixteen write-back entries held until B drain 0.1 rows a cycle against 0.25 needed, and a slow tenant can hold every entry.
     - target missed, isolation broken
     - Entries hold data only until their W beats are sent, a 64-entry tracker holds keys until B, and entries are under the per-tenant quota.
     - ``tb_perf_update_miss``, which fails (0.75 against 0.90, a known issue). ``tb_iso_quota`` holds a flooding tenant at its write-back cap while AW is held off. A low-weight tenant's slow write-backs against a high-weight tenant's update throughput are not measured
   * - 7
     - Payload rows held for a whole update miss cap one tenant at about 19 percent of the read bandwidth, and weighted shares collapse.
     - target missed
     - The payload moves into its pooled response row at issue, which returns the payload credit.
     - ``tb_perf_update_miss``, ``tb_perf_update_shares``
   * - 8
     - The descriptor mux and the address add or row-count compare in one cycle take about 2.3 ns against 2.08 ns.
     - timing not met
     - Cycle 2 holds only the hashes and the descriptor read. The checks and adds run in cycle 3 beside the tag RAM read.
     - ``make synth`` (setup slack of the full-size training top before layout)
   * - 9
     - An update miss needs 16 fill-buffer accesses per slot, not 12, and R writes cannot wait.
     - minor
     - The fill buffer is banked so that R writes never wait.
     - ``tb_review_fillbuf``, with the memory model's check that RREADY is never low out of reset
   * - 10
     - A flushed row is updated and then evicted, so two write-back entries match its key and the older one is stale.
     - data corruption
     - Placing a key in a write-back entry marks every older entry of that key superseded in the same slot. Older entries still write in order.
     - ``tb_model_cases`` (flush, update, flush, evict), row-state model
   * - 11
     - A lookup's AR is held behind a write whose B returns SLVERR, and is then served with stale HBM data. An MSHR copying from a write-back entry whose victim read later finds an uncorrectable word copies bad data.
     - data corruption
     - If the awaited write fails, the held AR is cancelled and the MSHR completes as a fill error, with POISON for every waiter. An MSHR copying from an entry with an uncorrectable word does the same.
     - ``tb_model_cases`` (held fill behind a failing write). The uncorrectable half: ``tb_data_errors`` (a lookup or update of a dirty victim with an uncorrectable word swept across its eviction, so that it hits the row, copies it from the write-back entry or finds the key poisoned), row-state model
   * - 12
     - Poisoned keys stay in the outstanding-write tracker, fill it, and stop every tenant's writes.
     - isolation broken, hang
     - Poisoned keys are kept in a separate poison store with a share per tenant (two at full size), and the tracker entry is freed at B. A poisoning that finds the tenant's share full poisons the whole table until software clears it.
     - ``tb_data_errors`` (one tenant's failing writes fill its share and poison its table while another tenant's writes, flushes and own write error proceed), row-state model with one share
   * - 13
     - An update finds an uncorrectable word and is dropped, and the next update of the row takes the forwarded result as valid data.
     - data corruption
     - The forwarded result carries the uncorrectable flag, and an update receiving it is dropped with POISON and writes nothing.
     - ``tb_data_errors`` (chain of three updates and a lookup in consecutive slots on an uncorrectable word, each beat), slot pipeline model
   * - 14
     - The first response beat leaves before the last beat has been SECDED-checked, so a later beat's uncorrectable word cannot change the status already sent.
     - data corruption
     - The response status in TUSER is valid only on the last beat (TLAST), and the host must not use the row before then.
     - ``tb_data_errors`` (uncorrectable word in each of the four beats of a lookup hit, response port always ready and ready 40 percent of cycles)
   * - 15
     - A flush of a stalled tenant blocks maintenance for every other tenant, because one command runs at a time.
     - isolation broken
     - Maintenance holds one waiting command per tenant and one for all. Only the set walk is exclusive, and a command claims it once its own wait has ended.
     - ``tb_maint`` (flush of a stalled tenant beside another tenant's flush), ``tb_review_impl`` (flush of another tenant's table completes while the stalled tenant's flush waits)
   * - 16
     - A poisoned key is cleared while a clean copy is resident. The copy is later dropped, and lookups then return HBM's older copy after having returned the newer one.
     - data corruption
     - A clear takes effect only once the key has no open MSHR and no pending write, and it drops any clean resident copy of the key.
     - ``tb_model_cases``, ``tb_data_errors`` (after the table clear, the row whose failed write filled the share reads memory's copy, not its clean copy)
   * - 17
     - A lookup matches a write-back entry at its read stage, and the entry is written and freed before the slot's write stage allocates the MSHR, which then waits forever.
     - hang
     - A write-back entry matched at the read stage is marked superseded and held for its forward copy at the read stage.
     - ``tb_corner_wb_update`` sweeps requests of the row in 8-cycle steps across the whole write-back, which passes through this window. The exact cycle is not targeted. Slot pipeline model
   * - 18
     - A miss is decided at its read stage while the write of its key is being suppressed. The key is poisoned before the MSHR is allocated, so no held AR is cancelled, and the AR returns the old HBM copy as OKAY.
     - data corruption
     - An AR is checked against the poison store when its hold ends, and an MSHR whose key is poisoned completes as a fill error.
     - ``tb_data_errors`` sweeps a request of a dirty victim with an uncorrectable word in 2-cycle steps across its eviction, and some requests miss while the write is being suppressed. The exact cycle is not targeted. Slot pipeline model
   * - 19
     - An update takes a forwarded result in the cycle where the update ahead of it has its write served, and the result is gone before it is taken.
     - data corruption
     - A forwarded result stays available until the following update has taken it.
     - ``tb_review_rmw``, ``tb_review_fillbuf`` (update, lookup and update of one row back to back), ``tb_data_errors`` (update chain on an uncorrectable word), slot pipeline model

Changes during implementation
-----------------------------

The architecture changed while the units were written. The changes below were
reviewed against the Interface specification and the Microarchitecture page,
by working cases through the slot timing and the unit links. No simulation or
model run was made for the review itself. The tests named in the last column
were written afterwards, are listed in ``dv/tests.txt`` and pass.

.. list-table:: Changes during implementation
   :header-rows: 1
   :widths: 4 16 30 8 24 18

   * - #
     - change
     - failing case, or the case tried
     - severity
     - fix, or reason for none
     - covered by
   * - C1
     - The tag key RAM has no write mask. A retirement reads its set in S+2 and writes it in S+3, and the request of the slot sees the new key through a patch in S+2.
     - A walk step (invalidate of table T2) and a retirement share a slot and a set. The retirement installs dirty row J in way w over clean V of T2, and the way state changes in S. With the patch on the request only, the walk reads way w as V with J's valid and dirty bits, writes J's row to V's address and drops J with its update. The Microarchitecture page still gives the retirement's tag write in S and one read per slot. The port budget holds: S+1, S+2 and S+3 of four cycles.
     - data corruption
     - Patch the slot's tag word in S+2 whatever the slot carries, request or walk step. Give the S+2 read, the S+3 write and the patch in the slot table, and two reads and one write in the RAM table. As built, tagpipe applies the patch to the word that both a request and a walk step read.
     - ``tb_corner_flush_updates`` (walks over four sets with two allowed ways while updates retire into them), ``tb_model_cases`` (lookup swept around a retirement), ``tb_maint``. A walk step and a retirement in one slot and set are reached only by chance. No tag RAM access assertion was checked for this review
   * - C2
     - A request whose key the retirement of its slot puts in a write-back entry is decided as a write-back match on that entry, allocated and superseded in the same cycle.
     - V is flushed (entry E0 matches, V stays resident) and updated again. A retirement evicts dirty V into E, and a lookup of V shares the slot. wbuf reports E0 in S+1 and claims it at the read stage. The decision takes E, but a claimed entry is released only when an MSHR has copied it, so E0 is never freed. A tag hit on any flushed resident row leaks its entry the same way, and sixteen leaks stop every retirement that needs an entry.
     - hang
     - The same-slot entry takes priority over wbuf's match. A read-stage claim holds the entry only until S+3 and is dropped unless ``wb_supersede_o`` names that entry. Older entries are superseded by the allocation rule. As built, wbuf holds a matched entry until S+4 and marks it superseded only when a supersede arrives.
     - ``tb_review_impl`` (three rounds of hits and updates on 32 flushed rows, then 400 dirty evictions through one way, which must drain), ``tb_model_cases`` (flush, update, flush, evict). A retirement and a lookup of its victim in one slot are not targeted
   * - C3
     - The read hold is kept in mshr. An MSHR waits for the newest pending write of its key and fails if that write's B fails. Completions broadcast in S to S+3 count for the allocation of slot S.
     - K is flushed (write W1), updated and evicted (W2). Lookup L1 copies from W2's entry and its clean row is dropped. Lookup L2 misses and waits for W2. W1's B is SLVERR and K is poisoned. W2 then completes OKAY, L2's AR is sent and L2 returns OKAY, where the interface requires POISON. The mshr links carry no key poisoning, so the cancel by key and the check at AR time have no path. The data returned is the newest.
     - wrong status
     - When a write completes with an error, wbuf marks every newer pending write of its key so that their completions are also broadcast with the error. Drop the check at AR time from the page. State that a tracker stops matching no later than the cycle of its broadcast. As built, wbuf passes an error on to every newer pending write of the key, and the wbuf test checks it with an older write failing on B and with an older write suppressed.
     - ``tb_review_impl`` (a lookup that misses after a copy from the second write's entry, held behind that write while the first write of the key fails on B, six timings, and a lookup queued in each cycle from 15 before to 10 after the failing B of its key's only write, always answered POISON), the ``wbuf`` unit test. The cycles are counted from the host queue, not from the allocation of the MSHR
   * - C4
     - axim publishes ``write_next_o``, because DRR reorders writes across tenants, and W beats may precede their AW.
     - The only condition on ``write_req_o`` is the key hold, so an AW can be handshaken while the entry's victim read is still queued. If that read finds an uncorrectable word, the four W beats must still be sent and HBM gets the raw row, against the outcome "the write is not sent". After ``POISON_CLEAR`` the row reads it as OKAY. The W order itself holds, because it is the AW pick order and AWVALID never waits for WREADY.
     - data corruption
     - wbuf requests the AW only once the entry's four beats are in and checked, so a suppressed write never enters the AW order and axim never names a tracker whose beats are missing. As built, an entry requests its write only when its copy-in is complete and free of uncorrectable words.
     - ``tb_data_errors`` (dirty victims and flushed rows with an uncorrectable word, AWREADY high, no AW of the row), ``tb_review_impl`` (AWREADY low for 100 cycles with WREADY high, W beats sent ahead of their AW)
   * - C5
     - Poisoned keys are kept in a 16-entry poison store with a share per tenant. A full share poisons the table. A clear waits for no open MSHR and no pending write and drops a clean resident copy.
     - Tenant A's share holds K1 and K2 of table T. K3 of T is updated and flushed, stays resident clean, and its B is SLVERR, so T is poisoned. Software clears T. The store never held K3, so nothing drops its clean copy. A lookup of K3 returns the update, a miss evicts the clean copy, and the next lookup returns HBM's older row. For a key clear, ``poison_clear_o`` goes to wbuf only, and no link carries the drop to tagpipe or the open-MSHR check from mshr.
     - data corruption
     - Run a clear in slots. wbuf offers each cleared key as a drop step, tagpipe invalidates the way if the key is resident clean, and the store entry is freed in that step's S+3 once mshr shows no open MSHR of the key. A table clear runs a table walk that drops every clean row of the table and lifts the table poison at its end. Show a pending clear in a status bit. As built, a write to ``POISON_CLEAR`` starts an invalidate of the table in its owner's place, or of all, and csr lifts the key and table poison only when that place reports done. Requests to the key get POISON until then. The pending clear shows as the place's busy bit, with no status bit of its own, and no per-key drop step was built.
     - ``tb_data_errors`` (table poisoned by a full share and cleared, rows read from memory after the clear), ``tb_model_cases`` (clear with a clean copy resident), row-state model with a table clear
   * - C6
     - Maintenance keeps one waiting command per tenant and one for all, tags requests with a per-tenant epoch, and refuses a place while a tenant of its scope has a count in its non-current epoch.
     - Tenant 0's host withholds response credits with requests queued. A flush of tenant 0 is accepted and waits. A flush of all is then written. The interface refuses a command only when its own place is taken, so it must be accepted, and the change refuses it. The refusal is needed, because accepted it would flip tenant 0 back and wait only for requests after the first command. The csr links carry place busy only, not the per-tenant bit that decides it in the setup cycle. Also tried: an all command waiting on stalled tenant 1 while a tenant-0 command flips tenant 0 again, which stays bounded because the non-current epoch takes no new requests.
     - interface incomplete
     - Add the case to the refusal list of the interface and show it per tenant in ``MAINT_STATUS``. Carry the per-tenant bit to csr. State that a wait follows the count of the non-current epoch. As built, maint shows the overlapping places busy from the cycle the first command arrives, and the interface lists the refusal.
     - ``tb_review_impl`` (flush of all refused with PSLVERR and counted while a stalled tenant's flush waits), the ``maint`` unit test
   * - C7
     - Bank queue order in a slot is retirement, request, walk step. ``bank_room`` needs three free entries in every bank, or six while a recent slot's operations are pending, and gates every slot.
     - Tried: a victim read, a fill write and a lookup in one bank, and the next slot at S+4 and at S+5 with three or six entries free. A slot needs at most three entries, and the next slot is decided in S+3 before they arrive, so six covers both. The Protocol models page (rule 15) still requires room for four operations.
     - minor
     - Reword rule 15 to three entries, or six while an earlier slot's operations are not yet queued. State that a slot counts as pending until its operations are in the queues, the cycle on the link included.
     - the queue-overflow assertion under ``tb_dataarr``. No directed top-level test of the gap
   * - C8
     - A lookup hit cuts through only if the port is free, its tenant holds a credit and no tenant has a queued response with a credit.
     - None found. Tried: a tenant with a completed response queued and a credit, whose hit is stored, so completion order holds. An update hit then a lookup hit of one row, where the update completes when its write lands, before the lookup's beat 0. Unloaded hit latency is 9 cycles, or 10 behind a payload move, against 12. In an all-hit stream every beat 0 finds the port free, so every hit cuts through.
     - none
     - None needed. Once one response is stored, later hits are stored as well, so 95 percent also needs the stored path to start a response in the cycle after the previous last beat. The egress section should state this.
     - ``tb_perf_hit`` (port use 1.00). A short pause in credits and an update followed by a lookup hit are not tested
   * - C9
     - Status is valid on the last beat only.
     - None found. Tried: a cut-through lookup with an uncorrectable word in beat 3 and the port stalled after beat 1. The remaining beats come from the banks and the status from the completion at beat 3. An update response has one beat, so its status is on its last beat.
     - none
     - None needed.
     - ``tb_data_errors`` (uncorrectable word in each beat of a lookup hit, response ready 40 percent of cycles)
   * - C10
     - A poison clear lifts the keys and table poison of its table once the writes of the table pending at its done have their B.
     - A dirty row of table T is written back after the walk of a clear of T has ended, and its B is SLVERR, either before the clear's done or after it while the lift waits for it. The key is poisoned and then lifted with the others, and a lookup returns HBM's older row as OKAY.
     - data corruption
     - Mark the poison held at the register write and lift only what is still marked at the done. A poisoning after the mark clears the marks of its key or table. The lift no longer waits for pending writes, because every write pending at the mark has its B before the done. As built, csr sends the clear to the poison store at its write and at its done.
     - ``top_poison_window`` (a table clear with B after the done, a clear of all with B before it), the mark and lift cases of ``tb_wbuf``

Update misses on the way into the fill buffer
---------------------------------------------

The update-miss path was changed so that the request that allocates an MSHR
is served from its R beats on their way into the fill buffer, and waiters of
one MSHR are chained through gradacc results (Microarchitecture page,
sections Miss stream budget and Mshr). The plan also needs W to carry a beat
every cycle across back-to-back writes, as wbuf now does by reading the write
after the head of the W order early (section Memory port). The plan was
reviewed before the RTL by working cases through it. Rows U1 to U5 come from that review, and rows U6 to U10 were found
while the RTL was written, by the assertions and tests named. Rows U11 to U14
come from a later review of the RTL change that worked cases through the
design documents. Row U15 was found by the stress test. Rows U16 and U17 come
from a review of the replay against a memory that pauses or interleaves a
burst, made before the RTL change that fixes U13. Every test named here was run on the final RTL and passed.

.. list-table:: Update-miss path findings
   :header-rows: 1
   :widths: 4 30 10 32 24

   * - #
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - U1
     - The pool holds six results and two more update beats are in gradacc. An R beat and a forwarded beat of other MSHRs arrive for a bank that dataarr's copy read takes, and both need the pool, which has no room. The Memory port section still said that an R beat never waits for a buffer access.
     - data corruption or RREADY low
     - Two pool entries are kept for the R beat and the forwarded beat of a cycle, and gradacc is offered an update beat only while the rest of the pool can take every result in gradacc and this one, results applied on the way in included. The offer is checked again in every cycle, because arriving beats can fill the pool while gradacc serves dataarr. The Memory port section now says where an R beat goes.
     - the pool-overflow assertion of the fill buffer in every test, ``tb_review_fillbuf`` (RREADY never low), ``perf_update_miss``, ``perf_merge_miss``
   * - U2
     - At one row every 4.44 cycles, MSHR B's beat 0 arrives while A's beat 0 result is still in gradacc. If a beat taken on the way in needed the beat's chain, B's beat would be written raw and replayed, which is the four-access path the change removes.
     - target missed
     - A beat taken on the way in takes no chain. It sets its MSHR's scoreboard bit, and a later waiter reads the buffer after the result lands. No later waiter can issue before then, because an MSHR is replayed only once its fill is complete.
     - ``perf_update_miss`` (0.93), ``perf_mixed_miss`` (0.99)
   * - U3
     - U1 and U2 are updates of one MSHR and beat. U2 takes the chain in the cycle in which U1's result leaves gradacc. If the queue entry matched only from the next cycle, U1's result would be neither written nor caught.
     - data corruption
     - In the cycle in which the chain's result leaves gradacc the chain no longer offers it and the scoreboard bit is still set, so no waiter of that MSHR and beat can issue. The result is written, and the waiter reads the buffer after it lands. A chain-scoreboard assertion checks that a chain always names a beat with a result in flight.
     - ``mshr`` unit test (random merges of lookups and updates on three seeds, about 1,900 chained beats on seed 1, and two directed cases of eight waiters behind an allocating update and lookup), ``perf_merge_miss`` and the memory image after its flush. The hand-off cycle is not swept by a directed test.
   * - U4
     - A fill from a write-back entry whose allocating request is an update, with a poisoned forwarded beat.
     - minor, wording
     - Forwarded beats are always written raw and replayed, so a poisoned forward fails the fill before any result of it is written. The row-source table says so.
     - ``mshr`` unit test (poisoned forwards), ``top_model_cases``
   * - U5
     - Where the beats of the write after the head wait while W is stalled, and whether they can belong to a write that is later suppressed.
     - minor, wording
     - They wait in wbuf's two-beat W queue. Only a write whose AW has been picked is named, and its beats are in and checked by then.
     - ``wbuf`` unit test (the W order model names the write after the head), ``perf_update_miss`` (W 0.93)
   * - U6
     - An allocating update takes beats 0 and 1 from R, and beat 2 carries SLVERR. The update was answered with POISON while its beats were still in the queue, so its response row could be reused before the queued beats read their payload from it.
     - data corruption
     - A failed MSHR answers its waiters only once no result of it is in flight and none of its beats is left in the queue.
     - ``mshr`` unit test (R errors after taken beats), ``top_fill_error``
   * - U7
     - An allocating lookup takes beats 0 and 1 from R, and beat 2 carries SLVERR. Egress received two beats and then a completion with POISON, and took a lookup completion with part of a row.
     - interface fault
     - A lookup's taken beats are held in the queue until its last beat is taken. A beat that is not taken drops them, and the lookup replays the row or fails with no beat sent.
     - egress assertion that a lookup completes with none or all four beats, ``top_fill_error``
   * - U8
     - An allocating lookup takes all four beats and completes from the queue before it is popped from the waiter list. Its response row is reused by a later update, which overwrites the list link stored at that row, so the MSHR's list is corrupted.
     - data corruption, hang
     - The lookup is unlinked from the waiter list in the cycle its last beat is taken, before it can complete.
     - an assertion that a waiting allocating request keeps its opcode, which fired in ``top_rows``, ``top_maint``, ``top_reset`` and ``top_trace`` before the fix and passes after it
   * - U9
     - The replay moved to another MSHR after every waiter, so in a merge-heavy stream the waiters of one MSHR never followed each other and the chain was not used.
     - target missed (replay rate)
     - The issue stage stays on one MSHR for up to eight waiters, then moves round robin. Eight bounds the time one MSHR can hold the replay to 32 cycles.
     - ``perf_merge_miss``
   * - U10
     - An allocating lookup's last beat waits in the replay queue for egress. The MSHR was no longer busy, so its row was copied into the way, and a later lookup of the row hit and was answered first.
     - wrong order
     - An MSHR stays busy while any of its beats is in the replay queue. The earlier design had the same window for replayed lookup beats, only shorter.
     - ``infer_lookup`` seed 2, which failed on the per-row order check before the fix
   * - U11
     - Tenant V has ten lookups of one row waiting on MSHR MV, and tenant U has two lookups of another row on MU. Both fills complete in the same cycle with the round robin at MV. The issue stage stayed on MV for eight waiters, so U's merged lookup issued 32 cycles later than with U alone, against 4 cycles in the isolation bound.
     - isolation broken
     - The issue stage stays on one MSHR only while no MSHR of another tenant has a complete fill with waiters ready, and otherwise moves round robin after each waiter. A merge-heavy single tenant keeps the stay (``perf_merge_miss`` 6.86 cycles per waiter and 0.246 responses per cycle, as before), and ``perf_update_miss`` (0.926) and ``perf_mixed_miss`` (0.994 and 0.992 on seeds 1 and 2) are unchanged.
     - an assertion that the stay ends at a pop while another tenant has waiters ready, in every test. The two waiters of another tenant already popped when U's fill completes (one issuing, one in the hand-off register) go ahead of U's waiter as well, which row U17 adds to the bound. The stay does not add to them. ``mshr_replay`` measures the case.
   * - U12
     - Allocating lookup L of MSHR M is dropped at beat 2 and replays the row from the buffer. M's waiter list is then empty, M retires as dropped, and M is reused by a write-back match while L's buffer reads are still queued.
     - none, not a fault
     - A dropped lookup stays in M's waiter list and replays from it, so M stays busy. The retirement can still come while M is busy, but an MSHR of any outcome is freed only once it has no waiter left, no waiter in the issue stage, no beat in the queue and no result in flight, so M cannot be reused until L's replayed beats have left. The freeing rule is now stated in the Mshr section of the microarchitecture.
     - an assertion that only a valid MSHR is busy (no queue entry, chain register or scoreboard bit names a free MSHR) and the existing assertion that an MSHR is freed only when not busy, in every test. The ``mshr`` unit test retires 236 to 254 MSHRs as dropped on its three seeds. With the busy term removed from the freeing rule in a copy of the RTL (a deliberate test bug, not committed), the new assertion fails on every seed of the ``mshr`` unit test. The exact sequence (drop, dropped retirement, reuse from a write-back entry with the queue head held) has no directed case.
   * - U13
     - Tenant V's allocating lookup takes beats 0 to 2, then the memory pauses V's burst or interleaves other IDs into it. The held beat 0 stops the queue head, so tenant U's entries behind it wait, U's R beats find the queue full and are dropped or written raw, and U's replays cost issue cycles and buffer reads that the budget counts as zero.
     - isolation broken, budget missed with an interleaving memory
     - Not fixed in this change. The hold is removed as row U16 describes.
     - see row U16
   * - U14
     - L is the only waiter of MSHR M. In the cycle its beat 3 is taken and L is unlinked, a merge appends waiter W to M. If the unlink took the new head from L's link, W would be lost.
     - none, not a fault
     - The unlink clears the list, and the append in the same cycle then makes W the head and skips the link write into L's row. A pop of the last waiter in the cycle of an append is handled the same way. The rule is now stated in the Mshr section of the microarchitecture.
     - assertions that a merged waiter is in its MSHR's list (pending, at the tail) in the next cycle, and that it is the head after a same-cycle unlink or pop of the last waiter, in every test, and the ``mshr`` directed case that merges a second lookup from four cycles before to four cycles after the allocating lookup's last R beat. With the bypass removed for the unlink in a copy of the RTL (a deliberate test bug, not committed), that case fails at the same-cycle merge on the assertion and on an unexpected response, and the random phase fails as well.
   * - U15
     - Lookup L allocates MSHR M, which falls back to a full replay and retires by a drop (clean, not admitted) while L still waits. M is closed, so a later lookup L2 of the same tenant and row misses, allocates MSHR N and is served from N's R beats, answering before L.
     - response order (data correct)
     - An MSHR allocated while a closed MSHR of its key is still valid holds its AR, and the POISON answers of a failed fill, until that MSHR is freed. The slot's key compare, shared with the match, names the newest closed entry of the key, registered until the command. A held entry freed before its own leader (one copied from a write-back entry) passes its followers on to that leader.
     - ``top_stress_order``, and the assertion that no R beat arrives for an MSHR while another valid, closed MSHR holds its key, in every test. On the commit where ``top_stress_order`` failed, the assertion alone fires at the closed MSHR before the order error, and with the fix the test passes.
   * - U16
     - As U13. The hold exists only so that egress receives a lookup's beats all at once. Egress already answers a POISON lookup whose row is incomplete with zero data, so a lookup beat taken from R can go to egress as soon as it reaches the queue head.
     - isolation broken, budget missed with an interleaving memory
     - A lookup beat taken on the way in is no longer held. It is written into the response row when it reaches the queue head, and the lookup completes with its beat 3. A beat that is not taken (queue full, R error) ends the taking for that fill, and the beats already written stay. Once the fill is complete the lookup replays only the beats it did not take, in beat order, or it fails with the fill and egress answers it with zero data. Egress now checks only that a lookup completing OKAY has all four beats. The queue head then waits only for egress or gradacc, never for an R beat.
     - ``mshr_replay``: a lookup of tenant V whose burst pauses for 64 cycles after beat 2 while four fills of tenant U arrive back to back or interleaved. U's lookups complete 2 cycles after their last R beat with no buffer read (limit 8), where the RTL before the change took 65 to 70 cycles and replayed most of them from the buffer. Also a full queue with partial replays and an R error after two taken beats. ``axi_r_iso_quota_pause`` and ``axi_r_iso_quota_step`` (a memory that pauses 30 percent of bursts or sets them aside, seeds 1 to 3): the quiet tenant's largest miss is 23 cycles at the flood's cap, 22 at the pool and 21 without credits against limits of 135, 167 and 135, and at most 22 at the layout size against 63 and 79. Before the change the same runs reached 273 and 381. The ``axi_r_stress_*`` runs, the ``mshr`` unit test, whose random phases answer 37 to 46 (training) and 122 to 163 (inference) lookups POISON after some beats were sent, ``top_fill_error`` and ``top_data_errors``
   * - U17
     - Tenant V has ten lookups merged on MSHR MV and its replay is under way. Tenant U's fill on MU completes while one of V's waiters is issuing and the next is in the hand-off register. Those two, and one more of MV taken by the round robin, go ahead of U's first waiter, where the isolation bound counts one for each MSHR of another tenant.
     - isolation bound incomplete (about 8 cycles)
     - The bound of the Interface specification now also counts the two waiters of other tenants already taken from their lists when U's fill completes. The RTL is not changed. Returning a popped waiter to its list needs its link rewritten and a second write into the heads, and a hand-off register filled only after the issuing waiter's last beat leaves a gap after every waiter, which costs the merge-heavy replay rate.
     - ``mshr_replay``: V's ten waiters and U's two on two MSHRs, U's fill completing 0 to 12 cycles after V's, on two pairs of MSHR ids. U's merged lookup completes 9 cycles after its fill alone and at most 9 cycles later with V (limit 12, three waiters)

Write-back release and memory-port deficits
-------------------------------------------

Two faults were found by working cases through the RTL of wbuf and axim. The
fixes below were planned before the RTL was changed, by the same method, and
the tests in the last column were written afterwards. Each new check was also
run by hand on the RTL before the fix, where it failed as stated.

.. list-table:: Write-back release and memory-port deficits
   :header-rows: 1
   :widths: 4 30 10 32 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - W1
     - Tenant B's dirty row K is written back into entry E, and B's later misses wait at its MSHR cap for write-back entries. Tenant A, now the only tenant issuing, sends a request naming K in every slot (a wrong-owner request answered with DECERR will do, because the key is probed before its check). Each probe renews the four-cycle hold on E, so E is not freed after its W beats are sent while the stream lasts. E is charged to B, so with a write-back minimum of 1 and the rest of the pool owed to other tenants, B's retirements wait on A without bound. A hot row whose flush copy sits in E, hit in every slot, and requests to a poisoned key do the same. Only the key of the latest slot is held, so a stream holds one entry at a time and cannot fill the buffer.
     - isolation broken (write-back minimum)
     - An entry stops answering the key probe once its last W beat has been taken, or, with an uncorrectable word, once its suppression is due. A later request to the key waits for the write's B, as it does once the entry is freed, so forwarding and per-row order are unchanged. Holds taken by earlier probes end within three cycles, and the entry is then freed.
     - The ``wbuf`` directed case that places a key in an entry charged to a tenant with a write-back cap of 1, probes the key in every slot and requires a new entry for that tenant within 12 cycles of the last W beat, then keeps the stream going for 4,000 cycles. On ``wbuf`` seeds 1 to 3 and ``wbuf_full`` seeds 1 and 2 the entry was freed 2 to 5 cycles after its last W beat, and the tenant sent 118 to 132 writes during the stream. Before the fix the entry was still held after 2,000 cycles and the tenant sent no write. The assertions that a draining entry never matches and stays held for at most three cycles run in every test.
   * - W2
     - Tenants U (weight 1) and V (weight 4) miss continuously and V also has write-backs waiting. Reads and writes shared one deficit, and each write round's end refilled V, also in the middle of a read round, so V took more than four AR picks ahead of U. When U's read and write took its last row in the same cycle, its deficit was left at -1 and needed two refills, so the AR term of the isolation bound counted twice.
     - isolation broken (AR term narrowed)
     - The AR and AW pickers each keep their own deficit per tenant, spent only by their own picks and refilled only at the end of their own rounds. Reads are shared by weight among reads and write-backs by weight among write-backs. A deficit never goes below zero, and the plain AR term holds with writes waiting.
     - The ``axim`` phase with four tenants at 4:2:1:1 missing continuously over 100,000 cycles, in which tenants 0 and 3 have writes waiting in 72% and 87% of the cycles. On seeds 1 to 3 the read shares are 0.500, 0.250, 0.125 and 0.125 (within 0.05% of each), and the most AR picks of other tenants while a tenant waits are 3, 3, 7 and 7 against AR terms of 7, 9, 10 and 10. Before the fix the shares were 0.377, 0.304, 0.152 and 0.167, and tenants 2 and 3 waited 15 and 44 picks. ``perf_shares`` and ``perf_update_shares`` (0.500, 0.250, 0.125, 0.125), ``iso_reprogram``, ``perf_writeback`` (W use 1.00) and ``perf_update_miss`` (0.926) are unchanged. Assertions check that every deficit stays between 0 and 15 and that a grant has deficit left.

Write errors behind a copy from the write-back buffer
-----------------------------------------------------

The fault below was found by the bounded proof of the MSHR rules once its
environment was allowed to answer writes with an error, and was then
reproduced at the top level. The fix was planned in this table before the
RTL was changed.

.. list-table:: Write errors behind a copy from the write-back buffer
   :header-rows: 1
   :widths: 4 30 10 32 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - M1
     - Dirty row K is evicted into entry E and its W beats are held by the memory, so E keeps matching. An update of K allocates MSHR M from E, and M records the wait for E's own write, as every allocation of a key with a write pending does. The four beats are copied, the update is answered and M's retirement is offered without a fill error. The W beats then go, and B returns SLVERR after M's retirement was registered but before M was freed. M takes the write's error, so its row is no longer final, the copy that its outcome (allocate or write-back) needs never starts, and M is never freed. Later requests to K are held behind M, and a tenant at an MSHR cap of 1 stops.
     - hang (MSHR leaked), isolation broken
     - An MSHR allocated from a write-back entry records no write to wait for and takes no write error, because its data is the entry's own and the entry's write cannot change it. Its requests are answered from the entry as before. The B error poisons K in the poison store, so requests decided after it get POISON until a clear, which drops the copy placed by M. Assertions check that no MSHR copied from an entry waits for a write, that a retirement taken carries the entry's current fill-error state, and that an MSHR gains no error once its retirement is taken.
     - ``top_review_wbfwd_error`` and ``top_review_wbfwd_error_layout``: an update, a lookup, or an update with a merged lookup copied from E, W released 8 to 56 cycles after the request at B latencies of 1 and 21, then the error log, POISON for the key, a fresh miss at an MSHR cap of 1, and the key after a poison clear. Before the fix, seeds 1 and 2 stop in the first round (an update, W released 8 cycles after it, B latency 1): the update's MSHR is never freed, and the next requests to K and the fresh miss are not answered in 20,000 cycles. With the new assertions and the old logic, ``NoErrorAfterTaken`` fires in that round. After the fix both seeds and the layout run pass all 150 rounds. The ``mshr``, ``mshr_infer``, ``mshr_replay``, ``wbuf`` and ``wbuf_full`` unit tests pass unchanged.

Pooling engine
--------------

The plan of the pooling engine was reviewed before any of its RTL by working
concrete cases through it. Rows P1 to P5 are the faults found, and the fixes
are in the Pooling engine interface specification and the Pooling engine
microarchitecture. The review also worked through the four-cycle accumulate
loop at 480 MHz, one write and one read per beat bank per row, 128 slots
against a 400-cycle row latency, the response credits against the cache's
limit of 255, a lookup after an update of one row through one tenant queue,
and the double rounding of BF16 payloads, and found them sound. It raised the
output latency limit from 12 to 16 cycles, because 12 left no margin once the
boundary registers were counted. The tests in the last column were written
afterwards from the two pooling documents. Except ``tb_pool_review_p5``, which
drives the lanes, scale and mac alone, they drive the engine from its ports
and check every request, payload beat and output beat against a reference
model, and the tenant of every response credit. Each passed on seeds 1 and 2,
the engine tests at full size in the training top. The engine tests also
passed on seed 1 at the layout size and, except ``tb_pool_review_p1``, on
seed 1 in the inference top. They are listed in ``dv/tests.txt`` with the
engine tests added later for the same rows.

.. list-table:: Pooling engine review findings
   :header-rows: 1
   :widths: 4 30 10 32 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - P1
     - A source sends a backward bag of 40 entries and then its gradient row. The entries wait for the row, the intake queue fills, the index port stops, and the source never reaches the gradient port.
     - hang
     - The gradient buffer takes up to four rows ahead of their bags. The interface specification forbids a source to make a gradient row wait for the entries of its own or a later bag, or entries wait for the row of a later bag.
     - ``tb_pool_review_p1``: bags of 9 to 48 entries, longer than the intake queue, with the gradient source held 3,000 cycles behind the index source (rows after their entries) and then the index source held 2,000 cycles behind (rows before), ten rounds of bags of 1 to 64 entries with both sources held for random times up to 300 cycles (rows between), and runs with random gaps on both ports, the output ready half the time and a row server at 200 to 400 cycles. Rows come between a bag's entries there only where the random holds place them. ``tb_pool_grad_between`` does it on purpose on the training top at full and layout size: backward bags of 9 to 200 entries, alone, back to back and around forward bags, with entry gaps, and under output and row-port backpressure with a row server at 20 to 400 cycles, each row sent 3 to 2,000 cycles after its bag's first entry is offered and never after an entry is taken. It checks that entries of each bag were taken both before and after its row, and every payload and output against the reference model. A source that sends a row only after its bag's entries, which the interface specification forbids, is not run
   * - P2
     - An empty backward bag sends no payload, so its gradient row is never freed, and after as many such bags as buffer rows every backward bag hangs. A forward bag whose last entry is refused leaves no slot with the last flag, so the next bag's rows are added into its sum and every later output is one bag off.
     - hang, data corruption
     - Every entry, empty and refused ones included, takes a slot that carries its bag's last flag and status and is complete at allocation. Every backward bag consumes exactly one gradient row and frees it after its last entry.
     - ``tb_pool_review_p2``: empty bags of one to four entries in both directions, bags whose last entry is refused for its format or direction, runs of twelve empty bags and of twelve backward bags that send nothing (an empty first entry, then refused entries), each followed by a normal bag, then 300 random bags mixing these, with the counters and the error log checked at the end. The first entry of a training bag is never refused, so bags whose only entry is refused (as ``BACKWARD``) run in the inference top only
   * - P3
     - Ten requests of tenant 1 are in flight when software writes tenant 2. Their responses carry tenant 1 and are ignored, the oldest slot never completes, and tenant 1's credit returns are lost.
     - hang
     - A ``TENANT`` write is refused with ``PSLVERR`` and logged unless the engine holds no slot and has every request and payload credit back.
     - ``tb_pool_review_p3``: a ``TENANT`` write with requests outstanding to a row server at 100 to 400 cycles, refused with ``PSLVERR`` and logged with the interrupt, ``TENANT`` unchanged and the traffic that follows checked. Then ``CTRL.enable`` cleared, ``STATUS.idle`` awaited, the write taken and a stream of the new tenant checked, a second refused write under it, and a return to the first tenant. Responses and credit pulses of other tenants run throughout, and at the layout size a write of a tenant above the build is refused. ``tb_pool_tenant_cut`` drives the cut at the top on both tops and at the layout size: with the engine idle it places two beats of an old-tenant response (dropped for its tag), writes ``TENANT``, and then sends nothing more of it, or its last beats, or beats of a new-tenant response that started before the write, or old-tenant credit pulses. It checks the log and ``ERR_COUNT`` (one ``RSP_TAG`` for the old response and one for a new-tenant response taken up again after the write), that the engine is idle with every credit, and the new tenant's traffic that follows against the reference model
   * - P4
     - A lookup with tag 0 is in flight when the engine alone is reset. The restarted engine sends a new request with tag 0 and takes the old response as its data with status OKAY. A reset between payload beats shifts the row server's beat count, so later updates carry wrong data.
     - data corruption
     - The engine and its row server share one reset. The interface specification says so and states what a reset of the engine alone does.
     - ``tb_pool_review_p4``: engine and row server reset together under forward traffic, between two beats of a payload, with the output stopped after 64 requests, and for one cycle with gradient rows half taken. The valid, ready and credit outputs, ``pready_o`` and ``irq_o`` are checked low in reset. In the first cycle after it the index source, and the gradient source where a row is queued, present a transfer, and the readies are checked low. The traffic after each reset is checked against the model restarted. Its first APB access starts in the second cycle, and it sends no credit pulse or response in the first. ``tb_pool_first_cycle`` runs every row of the first-cycle table on both tops and at the layout size: after a reset in mid-traffic (a response under way, a payload half sent, the output stopped for 3,000 cycles, a gradient row half taken) it offers in the first cycle an APB access (a ``STATUS`` read, a ``FORMAT_LO``, ``CTRL`` or ``TENANT`` write), an index entry, a gradient beat, a response beat (withdrawn after one cycle, held, or of another tenant) and credit pulses of the other tenants, each alone and together. It checks the three APB cycles, that the beat held is taken in the second cycle and dropped for its tag, that nothing is taken before ``CTRL.enable``, the registers, log and counters, and the traffic after against the model. A credit pulse of the engine's own tenant in the first cycle returns a credit that was never spent, which the interface specification makes a row-server error. ``pool_first_cycle_own_credit`` and its inference entry send it: the count stays at its start value and the credit assertions flag the surplus, as specified, so both are listed as known failures by design of their stimulus
   * - P5
     - A weight of +inf times a zero element gives ``0x7FC00000`` in hardware, while NumPy on x86-64 gives ``0xFFC00000``, so a bit-for-bit compare fails.
     - minor (false test failure)
     - The reference model maps every NaN to the canonical one after each multiply, add and cast, as the interface specification states.
     - ``tb_pool_review_p5``: every pair of 22 special operands (zeros of both signs, subnormals, largest finite values, infinities, quiet and signalling NaN of both signs) and 20,000 random pairs through the multiply lane, NaN payloads, overflow, ties and subnormals through the rounding lane, special weights and gradients through scale and special weights and rows through mac in both formats, each compared bit for bit with a reference that maps every NaN to the canonical one and whose host multiply is checked against an integer one, +inf times zero included. ``tb_pool_review_p5_engine``: 300 bags of both directions and formats whose rows, gradients and weights carry these values, through the whole engine. The NumPy and ml-dtypes case files are not read by either test

Adagrad engine
--------------

The plan of the Adagrad engine was reviewed before any of its RTL by working
concrete cases through it, with the requirements, the plan and the host and
row port sections of the cache's and the pooling engine's interface
specifications in hand. Rows A1 to A5 are the faults found, and the fixes are
in the Adagrad engine interface specification and the Adagrad engine
microarchitecture. The review also found the chain of pooling engine, Adagrad
engine and cache free of credit deadlock, because every forwarded request
carries its response credit and every own response is paid from one. It
accepted that a poisoned row that is updated often stays poisoned until
software rewrites it, and that each of its updates waits for the responses of
all earlier requests. Every entry and seed of the tests named in the last
column was run with ``make test`` and passes (Verification, section Adagrad
engine), and the formal proof named in row A2 passes with ``make formal``.

.. list-table:: Adagrad engine review findings
   :header-rows: 1
   :widths: 4 30 10 32 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - A1
     - The engine is idle when software starts the walk of table 3's region. Ten cycles later the host, which still holds its credits, sends an update of row 900. It is admitted and reads word 900 before the walker reaches it, so it gets a false POISON from power-up bits or computes k from garbage, and the row server applies the result with OKAY. The walker then overwrites the word and the state step is lost, and the walker and the pipeline, which never stalls, both want the single port.
     - data corruption
     - ``INIT`` and ``WRITE`` are fences. From the access cycle of the command no update of an Adagrad table is admitted. The command waits until the updates admitted before it have written their words, writes the store alone, and admission resumes when it ends. The interface specification names the side of the fence of every update by its payload credit pulse.
     - ``ada_fence``: around an ``INIT`` of 2,048 words (512 at the layout size) and a ``WRITE``, a lookup and a raw update presented in the two cycles after the access cycle, which must be admitted ahead of the fenced updates, then updates of the first and the last word written, which the harness requires to be admitted only after the command has ended, and a lookup behind them, which must be admitted after them. Then an update presented 0 to 16 cycles before the access cycle of a ``WRITE`` of its word and of an ``INIT`` of its region, where the test requires one admitted within a cycle of the access cycle and one presented before it and held by the fence (in ``make test`` a seed admitted 25 to 27 of the 34 up to the access cycle, one in the access cycle itself, and held 7 to 9). Every response and the words read back are checked against the model. ``ada_stress`` runs ``INIT`` and ``WRITE`` under random traffic
   * - A2
     - Word w holds a double-bit error. U1 reads it, is answered POISON and writes nothing. U2 of the same row, four cycles later, takes U1's adder output by forwarding, computes a wrong payload that the row server applies with OKAY, and writes it back with fresh check bits, so the error disappears. At eight cycles U2 would have read the store and been answered POISON.
     - data corruption
     - A poison bit travels with every forwarded or queued state value. An update that takes a poisoned value is answered POISON, writes nothing and logs ``STATE_POISON``.
     - ``ada_rows``: two updates of an uncorrectable word at every spacing from 0 to 16 cycles of the host, each answered POISON and logged, the word then rewritten and stepped, and a poisoned word shared by two tables. ``ada_stress``: words made uncorrectable or given one bit in error under traffic. ``ada_state``: the hazard sequence of the state unit, every spacing from 4 to 16 cycles but 7 with clean, correctable and poisoned words. Proved by ``ada_state:prove`` (``make formal``), without a bound, at four state words: every stepped update picks the value and poison bit written by the last earlier update of its word or by the last ``INIT`` or ``WRITE`` of it, at any spacing of four cycles or more but seven. Poison comes from the store's contents after reset. A fault that arises in a word after it was written, and the indirect read, are not in the proof
   * - A3
     - A stepped update is forwarded and the cache's fill fails, so it answers POISON, meaning not applied. The engine advanced m at admission. A host that replays the update advances m twice, and the models had no rule for the case.
     - data corruption in the models, protocol meaning changed
     - For a stepped update, POISON or DECERR from the row server means the weights were not changed but the state step stays. The engine counts such responses in ``ROW_ERRORS`` and logs them by tag, the models advance m for every stepped update admitted, and the interface specification forbids hosts to replay. The next update of the word needs m within four cycles, so the step cannot wait for the response.
     - ``ada_rows`` and ``ada_stress``: POISON, DECERR and status 3 from the row-server model on stepped updates, with the later updates of the same words checked against the model, which keeps every state step, and the words read back with ``READ``. ``ada_sys`` and ``ada_sys_full`` (Adagrad engine, section System test), run 5: read errors (SLVERR and DECERR) injected by the AXI memory model on rows of tables with and without Adagrad, with every state word checked to hold the step of each update answered POISON, and the failing rows checked never to be written
   * - A4
     - At one update in four cycles, 95% of the payload port needs 24 / H of at least 0.2375, so H of at most 101 cycles. The stage floor of the planned parts is about 105 cycles, which gives 91 to 94%.
     - missed target
     - 48 buffer rows (8 for payloads not yet admitted, 40 for admitted updates), a 64-entry flight queue and a scalar queue for every admitted update. The microarchitecture carries the depth table, which gave H of 108 cycles at the rate unit's placeholder depth, and a design whose H passes 150 cycles is reworked. With the rate unit as built (33 cycles) the table gives H of 76 cycles, and ``ada_perf_update`` measured a row held at most 83 cycles from its payload credit pulse to its last payload beat (``make test``).
     - ``ada_perf_update`` and ``ada_perf_hot``: 80,000 row payload beats in 80,000 cycles over 20,000 updates (100% against 95%) in ``make test``, an update reaches the row request port at most 78 cycles after its payload credit pulse (target 152) and a row is held at most 83 cycles (H, rework limit 150)
   * - A5
     - An update has written its state step when a reset comes before its payload leaves. The state holds G but the weights never get p, and the cache drops its own dirty rows, so state and weights disagree. A reset asserted close to a RAM write edge can also change the RAM's control flops under the macro.
     - data corruption after reset
     - The contents of the state store are unknown after any reset. Software initialises the regions it uses, or restores state and weights together from one checkpoint, after every reset.
     - ``ada_reset``: seven resets of the engine, its host model and its row-server model in mid-traffic, one while stepped updates wait with their state written and their payloads not sent, one inside an ``INIT`` walk and one in a run of updates of one row. In the first cycle after each, a request, a payload beat, a response credit, a row response beat of another tenant and the setup cycle of an APB write. Then re-initialisation and traffic checked against the model restarted. The row credit inputs get no pulse in that cycle, because no credit has been spent

Writing the specification changed the plan in these points, which have not
been reviewed yet:

* Updates are admitted only in the first cycle of a four-cycle frame. With
  admission at any spacing of four or more cycles, an update seven cycles
  behind another would need the state port for its read in the cycle of the
  other's write.
* Every update answered POISON for its state word is one ``STATE_POISON``
  event, where the plan logged once per word. Whether an update takes the
  poison from the store or by forwarding depends on its spacing, which the
  ports do not show, so the count would not be predictable.
* An update of an Adagrad table whose row is outside the state region still
  takes a place and a buffer row, so rows are freed in admission order.
* A request presented in the first cycle after reset is refused, because the
  host request port now has a ready that is low in that cycle. The cache
  accepts such a request.
* A ``TENANT`` write that is taken clears the upstream response credits held.
* The state store needs the kit's 2048 x 39 macro in the RAM wrapper, and the
  SECDED leaves need a 32-bit data width.
