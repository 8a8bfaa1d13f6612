Design review
=============

Every plan in this repository was reviewed before its RTL by reviewers who had
no part in it. They worked concrete cases through it, recomputed its budgets
and reported only the faults they could show. Later changes to the
architecture were reviewed the same way, and faults that tests and proofs
found in the RTL are listed with them. Each row gives the failing case, its
severity, the fix now in the specification (or the reason for none), and the
test or run that covers it. Every test named passes unless its cell says
otherwise.

Cache
-----

Three reviewers took the cache's plan. One worked through ordinary operation,
one through limits, errors and mode changes, and one through the budgets.
Rows 1 to 9 are their findings. Rows 10 to 19 come from a second review made
once the protocol models had run (Protocol models).

.. list-table:: Cache plan
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - An update hit and a lookup of one resident row issue in consecutive slots, and the update's write reaches the bank queue after the lookup's read. A victim about to be retired fails the same way.
     - data corruption
     - An update hit queues its read and a placeholder for its write together, and nothing on the row passes the placeholder. A following update takes gradacc's forwarded result.
     - ``tb_review_rmw``, ``tb_review_victim``, slot pipeline model
   * - 2
     - A dirty row is evicted and its write waits. A lookup copies the row from the write-back entry and drops it unadmitted, and the next lookup's AR overtakes the write.
     - data corruption
     - An AR waits for the B of every pending write of its key, and a second AW of a key waits behind the first.
     - ``tb_review_wbread``, ``tb_corner_wb_update``, the memory model's overlap check, row-state model
   * - 3
     - A flush finds a dirty row already evicted by traffic and reports completion before that row's write reaches HBM.
     - data corruption
     - Completion waits for the B of every write in the write-back buffer or the tracker at the end of the walk.
     - ``tb_maint`` (flush under traffic), ``tb_corner_flush_updates``
   * - 4
     - A dirty row with an uncorrectable word is evicted, its write is suppressed, and the next lookup returns the old HBM copy as OKAY.
     - data corruption
     - A suppressed write, or one answered with an error on B, poisons its key, and requests to the key return POISON until software clears it.
     - ``tb_data_errors``, ``tb_fill_error``, ``tb_model_cases``, row-state model
   * - 5
     - One tenant withholds response credits, and a flush of another tenant's table waits for its requests for ever.
     - isolation broken, hang
     - Maintenance waits only for the requests of tenants in its scope.
     - ``tb_maint`` (flush while another tenant withholds its credits)
   * - 6
     - Sixteen write-back entries held until B drain 0.1 rows a cycle where a miss stream needs 0.25, and a slow tenant can hold them all.
     - target missed, isolation broken
     - Entries hold data only until their W beats are sent, and a 64-entry tracker holds keys until B. Entries count against the tenant's quota.
     - ``tb_perf_update_miss``, ``tb_iso_quota``. A slow tenant's effect on another's update throughput is not measured
   * - 7
     - Payload rows held for a whole update miss cap a tenant at about 19% of the read bandwidth.
     - target missed
     - The payload moves into its pooled response row at issue, which returns the payload credit.
     - ``tb_perf_update_miss``, ``tb_perf_update_shares``
   * - 8
     - The descriptor mux and the address add take about 2.3 ns in one cycle against 2.08 ns.
     - timing not met
     - The checks and adds move to the next cycle, beside the tag RAM read.
     - ``make synth`` of keyhash and of the full-size training top (Synthesis, section Synthesis results)
   * - 9
     - An update miss needs 16 fill-buffer accesses per slot, not 12, and R writes cannot wait.
     - minor
     - The fill buffer is banked so that R writes never wait.
     - ``tb_review_fillbuf`` (RREADY never low)
   * - 10
     - A flushed row is updated and evicted, so two write-back entries match its key and the older one is stale.
     - data corruption
     - Placing a key in a write-back entry marks every older entry of the key superseded, and they still write in order.
     - ``tb_model_cases`` (flush, update, flush, evict), row-state model
   * - 11
     - An AR held behind a write whose B is SLVERR returns stale data. An MSHR copying from a write-back entry whose victim read later finds an uncorrectable word copies bad data.
     - data corruption
     - In both cases the MSHR completes as a fill error, with POISON for every waiter.
     - ``tb_model_cases``, ``tb_data_errors``, row-state model
   * - 12
     - Poisoned keys stay in the outstanding-write tracker, fill it and stop every tenant's writes.
     - isolation broken, hang
     - Poisoned keys go to a poison store with a share per tenant (two at full size), and the tracker entry is freed at B. A full share poisons the whole table.
     - ``tb_data_errors`` (one tenant fills its share while another proceeds), row-state model
   * - 13
     - An update finds an uncorrectable word and is dropped, and the next update of the row takes the forwarded result as valid data.
     - data corruption
     - The forwarded result carries the uncorrectable flag, and an update that takes it is dropped with POISON and writes nothing.
     - ``tb_data_errors``, slot pipeline model
   * - 14
     - The first response beat leaves before the last is checked, so a later uncorrectable word cannot change the status sent.
     - data corruption
     - The status in TUSER is valid only on the TLAST beat, and the host must not use the row before it.
     - ``tb_data_errors`` (an uncorrectable word in each beat)
   * - 15
     - A flush of a stalled tenant blocks every other tenant's maintenance, because one command runs at a time.
     - isolation broken
     - Maintenance holds one waiting command per tenant and one for all, and only the set walk is exclusive.
     - ``tb_maint``, ``tb_review_impl``
   * - 16
     - A poisoned key is cleared while a clean copy is resident, the copy is dropped, and lookups then return HBM's older copy.
     - data corruption
     - A clear takes effect once the key has no open MSHR or pending write, and drops any clean resident copy.
     - ``tb_model_cases``, ``tb_data_errors``
   * - 17
     - A lookup matches a write-back entry that is freed before the slot allocates the MSHR, which then waits for ever.
     - hang
     - An entry matched at the read stage is held for its forward copy.
     - ``tb_corner_wb_update`` (8-cycle sweep, exact cycle not targeted), slot pipeline model
   * - 18
     - A miss is decided while the write of its key is being suppressed, and its AR returns the old HBM copy as OKAY.
     - data corruption
     - An MSHR whose key is poisoned completes as a fill error. The check at AR time planned here was later replaced (row C3).
     - ``tb_data_errors`` (2-cycle sweep, exact cycle not targeted), slot pipeline model
   * - 19
     - An update due to take the forwarded result of the update ahead finds it gone, because that write was served in the same cycle.
     - data corruption
     - A forwarded result stays available until the following update has taken it.
     - ``tb_review_rmw``, ``tb_review_fillbuf``, slot pipeline model

Changes during implementation
-----------------------------

These changes were made while the cache's units were written. They were
reviewed against the Interface specification and the Microarchitecture by
working cases through the slot timing and unit links, without simulation or
model runs. The tests came afterwards.

.. list-table:: Changes during implementation
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Change and failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - C1
     - A retirement reads its tag set in S+2 and writes it in S+3 (the RAM has no write mask), so a walk step in the same slot and set drops the new row.
     - data corruption
     - The S+2 patch applies to the slot's tag word whatever the slot carries, request or walk step.
     - ``tb_corner_flush_updates``, ``tb_model_cases``. The exact case is reached only by chance
   * - C2
     - A request whose key its own slot's retirement places in a write-back entry claims an older entry of the key, which is never freed. Sixteen leaks stop every retirement.
     - hang
     - The same-slot entry takes priority over the match, and a read-stage claim lapses at S+3 unless a forward names the entry.
     - ``tb_review_impl``, ``tb_model_cases``. The exact case is not targeted
   * - C3
     - An MSHR waits for the newest pending write of its key. An older write fails on B, the newer completes, and the held lookup returns OKAY where POISON is required.
     - wrong status
     - A write that completes with an error passes the error on to every newer pending write of its key, and the check at AR time is dropped.
     - ``tb_review_impl`` (a lookup in each cycle around the failing B), the ``wbuf`` unit test
   * - C4
     - An AW can be taken while its victim read is queued, so a write later suppressed for an uncorrectable word still sends the raw row.
     - data corruption
     - An entry requests its AW only once its four beats are in and free of uncorrectable words.
     - ``tb_data_errors`` (no AW of the row), ``tb_review_impl`` (W beats ahead of their AW)
   * - C5
     - A table poisoned by a full share is cleared, but a key the store never held keeps its clean copy, which is later dropped, and HBM's older row is returned.
     - data corruption
     - A write to ``POISON_CLEAR`` runs an invalidate of the table (or of all), and the poison is lifted when it is done.
     - ``tb_data_errors``, ``tb_model_cases``, row-state model with a table clear
   * - C6
     - A flush of all written while a stalled tenant's flush waits must be refused, or it would flip that tenant's epoch back, and the interface did not say so.
     - interface incomplete
     - The interface lists the refusal, and the overlapping places show busy.
     - ``tb_review_impl``, the ``maint`` unit test
   * - C7
     - A slot needs three free entries in each bank queue, or six while an earlier slot's operations are pending, where the models asked for four.
     - minor
     - The Microarchitecture (section Dataarr) gives three or six, and the Protocol models refer to it.
     - the queue-overflow assertion of ``tb_dataarr``
   * - C8
     - A lookup hit cuts through only with the port free, a credit, and no queued response holding a credit. No fault was found.
     - none
     - None needed. Once one response is stored later hits are too, so the stored path must start right after the previous last beat.
     - ``tb_perf_hit``. A pause in credits is not tested
   * - C9
     - The status is valid on the last beat only. No fault was found.
     - none
     - None needed.
     - ``tb_data_errors``
   * - C10
     - A row of table T is written back after the walk of a clear of T and fails on B, and the new poison is lifted with the old.
     - data corruption
     - The poison held at the register write is marked, and only what is still marked at the done is lifted.
     - ``top_poison_window``, the mark and lift cases of ``tb_wbuf``

Update misses on the way into the fill buffer
---------------------------------------------

The update-miss path serves the request that allocates an MSHR from its R
beats on their way into the fill buffer, chains the waiters of one MSHR
through gradacc results, and keeps W busy across back-to-back writes
(Microarchitecture, sections Miss stream budget, Mshr and Memory port). U1
to U5 come from the review of the plan, U6 to U10 from assertions and tests
while the RTL was written, U11 to U14 from a review of the RTL against the
design documents, U15 from the stress test, and U16 and U17 from a review of
the replay against a memory that pauses or interleaves a burst. Every test
named was run on the final RTL.

.. list-table:: Update-miss path
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - U1
     - The write pool holds six results with two update beats in gradacc when an R beat and a forwarded beat arrive, and neither finds room.
     - data corruption or RREADY low
     - Two entries are kept for the R and forwarded beats, and gradacc takes an update beat only while the rest of the pool can hold every result in flight.
     - the pool-overflow assertion, ``tb_review_fillbuf``, ``perf_merge_miss``
   * - U2
     - One MSHR's beat 0 arrives while another's beat 0 result is in gradacc, and a beat that needed the chain would be written raw and replayed.
     - target missed
     - A beat taken on the way in takes no chain. Later waiters read the buffer after its result lands.
     - ``perf_update_miss``, ``perf_mixed_miss``
   * - U3
     - U2 takes the chain in the cycle U1's result of the same beat leaves gradacc, so the result is neither written nor caught.
     - data corruption
     - In that cycle the chain no longer offers the result, and the waiter reads the buffer after the write.
     - the ``mshr`` unit test, ``perf_merge_miss``. The hand-off cycle is not swept
   * - U4
     - A fill from a write-back entry allocated by an update, with a poisoned forwarded beat.
     - minor, wording
     - Forwarded beats are written raw and replayed, so a poisoned forward fails the fill before any result is written.
     - the ``mshr`` unit test, ``top_model_cases``
   * - U5
     - Where the next write's beats wait while W is stalled, and whether that write can be suppressed.
     - minor, wording
     - They wait in a two-beat W queue, and only a write whose AW was picked is named.
     - the ``wbuf`` unit test, ``perf_update_miss``
   * - U6
     - An allocating update takes two beats before an R error and is answered POISON while they are queued, so its response row can be reused under them.
     - data corruption
     - A failed MSHR answers its waiters only once nothing of it is queued or in flight.
     - the ``mshr`` unit test, ``top_fill_error``
   * - U7
     - An allocating lookup takes two beats before an R error, so egress gets two beats and then a POISON completion.
     - interface fault
     - The taken beats were held until the last one (replaced by U16).
     - an egress assertion, ``top_fill_error``
   * - U8
     - An allocating lookup completes before it leaves its waiter list, and an update reusing its response row overwrites the link stored there.
     - data corruption, hang
     - The lookup is unlinked in the cycle its last beat is taken, before it can complete.
     - an assertion that fired in ``top_rows`` and three other tests before the fix
   * - U9
     - The replay moved to another MSHR after every waiter, so a merge-heavy stream never used the chain.
     - target missed
     - The issue stage stays on one MSHR for up to eight waiters (narrowed by U11).
     - ``perf_merge_miss``
   * - U10
     - An allocating lookup's last beat waits in the replay queue while its MSHR is not busy, so a later lookup hits the copied row and is answered first.
     - wrong order
     - An MSHR stays busy while any of its beats is in the replay queue.
     - ``infer_lookup`` seed 2, which failed the per-row order check before the fix
   * - U11
     - Tenant V has ten lookups on one MSHR and tenant U two on another, and both fills complete together. U's lookup waits 32 cycles, where the bound allows 4.
     - isolation broken
     - The issue stage stays on one MSHR only while no other tenant's MSHR has a complete fill with waiters ready.
     - an assertion, ``mshr_replay``, ``perf_merge_miss``
   * - U12
     - Lookup L replays from the buffer while its MSHR retires as dropped and is reused.
     - none
     - Not a fault, because L stays in the MSHR's list and an MSHR is freed only when nothing of it is left (Microarchitecture, section Mshr).
     - an assertion, which fails on a copy with the busy term removed (a deliberate test bug)
   * - U13
     - A lookup takes three beats and the memory pauses its burst, so the held beats stop the queue head and other tenants' beats are written raw.
     - isolation broken with an interleaving memory
     - Fixed by U16.
     - see U16
   * - U14
     - A merge appends W in the cycle the only waiter L is unlinked, and W is lost if the unlink takes its head from L's link.
     - none
     - Not a fault, because the same-cycle append makes W the head (Microarchitecture, section Mshr).
     - assertions, and an ``mshr`` case that fails on a copy without the bypass (a deliberate test bug)
   * - U15
     - Lookup L's MSHR retires as dropped while L waits, so a later lookup of the row allocates a new MSHR and answers first.
     - response order
     - A new MSHR of a key whose closed MSHR is still valid holds its AR and POISON answers until the old one is freed.
     - ``top_stress_order``, an assertion
   * - U16
     - As U13.
     - isolation broken with an interleaving memory
     - A taken beat goes to egress at the queue head, and the lookup replays only the beats it did not take.
     - ``mshr_replay``, ``axi_r_iso_quota_pause`` and ``_step``, ``axi_r_stress_*``
   * - U17
     - Three waiters of another tenant go ahead of U's first waiter, where the bound counted one per MSHR.
     - bound incomplete (about 8 cycles)
     - The bound in the Interface specification counts them. The RTL is unchanged, because returning a popped waiter costs replay rate.
     - ``mshr_replay``

Write-back entries that keep answering after a forward
------------------------------------------------------

An MSHR allocated from a write-back entry used to mark the entry superseded,
so once that MSHR retired without placing the row, later requests to the row
waited for the write's B and read HBM again (F1). Now the MSHR holds the entry
only for its forward copy, and the entry answers its key until its last W beat
is sent or a newer entry of the key is placed. The change was reviewed from
the requirements, the design documents and the protocol models, without the
RTL. Rows F1 and F2 were shown by the models (Protocol models).

.. list-table:: Write-back entries after a forward
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - F1
     - Dirty row A is evicted into entry E, whose W beats wait. A lookup of A copies from E, which marks E superseded, and A is not admitted. The next request of A finds no MSHR and no entry, so it waits for E's write and B and reads HBM again.
     - requirement missed (a read on a row in the write-back buffer waits for W)
     - An MSHR allocated from an entry holds it only for its forward copy. The entry keeps matching until its last W beat is sent, and placing a newer entry of the key still supersedes it.
     - ``tb_review_wbfwd_retired``, ``tb_wbuf`` (forwarded entry probed again), row-state and slot pipeline models (``FIX_KEEP_LIVE``)
   * - F2
     - Lookup L1 of A copies from live entry E, and its MSHR retires as a drop while L1 still waits for its replay. Lookup L2 of A matches E, which is still live, and its new MSHR copies from E without waiting, so L2 is answered before L1.
     - response order (data correct)
     - The hold of row U15 also covers the replay. An MSHR allocated while a closed MSHR of its key is valid answers no waiter until that MSHR is freed, while its forward copy runs. The slot pipeline model holds the copy instead, which gives the same order of answers.
     - ``tb_review_wbfwd_order``, ``tb_mshr`` (one key copied by successive MSHRs), rule ``MshrAnswersInKeyOrder`` (bounded, depth 24), slot pipeline model (``FIX_HOLD_COPY``)

These cases held under the rule, each worked from the decision order (MSHR
match, poisoned key, tag hit, write-back match) and the rule that a newer
entry supersedes older ones:

* The forwarded row is placed, updated in the cache and evicted dirty, or
  flushed. The new entry supersedes E and writes after E's B.
* The forwarded row is placed clean and then evicted, or dropped by an
  invalidate. E holds the same value and answers the next request.
* A non-admitted update copied from E goes back out through a new entry at
  retirement, which supersedes E in that slot. The next request copies from
  the new entry once its copy-in is done.
* A flush or invalidate walk meets E unsent. A tag hit is decided before E,
  and completion waits for E's B as for any write in the buffer.
* E holds an uncorrectable word. Each MSHR copied from it completes as a fill
  error with POISON, and the suppression then poisons the key.
* E's write fails on B. Requests decided before E's last W beat are answered
  from E, and later ones get POISON, as the Interface specification states.
* A request arrives while E's forward copy runs. It merges into the open
  MSHR, and the models assert that no entry is matched during its copy.
* A way mask changes. Lookups search every way, so a placed row in a removed
  way still hits first.

Two points could not be shown without the RTL's timing, and its assertions
should cover them. An entry can now be held again after its hold was
released, so a release and a new match in one cycle must leave the entry
held. An entry with an uncorrectable word must stop matching once its
suppression is due, whatever its hold, or requests that keep taking the hold
can postpone the suppression and the entry's release. The models have no
fairness, so they cannot show the second.

Faults found in the RTL
-----------------------

W1 and W2 were found by working cases through the RTL of wbuf and axim, and M1
by the bounded proof of the MSHR rules once writes could fail. Each fix was
planned before the RTL changed, and each new check failed on the RTL before
it.

.. list-table:: Faults found in the RTL
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - Tenant A probes key K in every slot after B's write-back entry for K has sent its W beats, and each probe renews the hold, so B waits on A.
     - isolation broken
     - An entry stops answering the probe once its last W beat is taken, and a later request waits for B.
     - a ``wbuf`` directed case, assertions
   * - W2
     - Reads and writes shared one deficit, so a weight-4 tenant with writes waiting took more than four AR picks ahead of a weight-1 tenant.
     - isolation broken
     - The AR and AW pickers keep their own deficits, never below zero.
     - the ``axim`` test at 4:2:1:1 with writes waiting, deficit assertions
   * - M1
     - An MSHR copied from a write-back entry takes the entry's write error after its retirement is registered and is never freed.
     - hang, isolation broken
     - Such an MSHR takes no write error, because its data is the entry's own. The error still poisons the key.
     - ``top_review_wbfwd_error``, assertions

Pooling engine
--------------

One reviewer took the pooling engine's plan with the requirements and the
cache's Interface specification. The accumulate loop, beat bank ports, slot
count, response credits and BF16 double rounding held. The output latency
limit was raised from 12 to 16 cycles, because 12 left no margin for the
boundary registers.

.. list-table:: Pooling engine plan
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A source sends a backward bag of 40 entries and then its gradient row, so the intake queue fills and the row is never sent.
     - hang
     - The gradient buffer takes rows ahead of their bags, and a source must not make a row wait for the entries of its own or a later bag.
     - ``tb_pool_review_p1``, ``tb_pool_grad_between``. A row sent only after all its bag's entries is not run
   * - P2
     - An empty backward bag frees no gradient row, so the buffer runs out. A refused last entry leaves no last flag, so every later output is one bag off.
     - hang, data corruption
     - Every entry, empty or refused, takes a slot with its bag's last flag and status, and every backward bag consumes one gradient row.
     - ``tb_pool_review_p2``
   * - P3
     - Software writes tenant 2 while requests of tenant 1 are in flight, so their responses are ignored and the oldest slot never completes.
     - hang
     - A ``TENANT`` write is refused with PSLVERR unless the engine is idle with every credit back.
     - ``tb_pool_review_p3``, ``tb_pool_tenant_cut``
   * - P4
     - The engine alone is reset with a lookup of tag 0 in flight, and takes its response for a new tag 0 request.
     - data corruption
     - The engine and its row server share one reset.
     - ``tb_pool_review_p4``, ``tb_pool_first_cycle``
   * - P5
     - Infinity times zero gives ``0x7FC00000`` in hardware and ``0xFFC00000`` in NumPy on x86-64.
     - minor (false failure)
     - The reference model makes every NaN canonical after each operation.
     - ``tb_pool_review_p5``, ``tb_pool_review_p5_engine``

Adagrad engine
--------------

One reviewer took the Adagrad engine's plan with the requirements and the
host and row port sections of the cache's and the pooling engine's interface
specifications (A1 to A5). The chain of the three blocks was found free of
credit deadlock, because every forwarded request carries its response
credit. A poisoned row that is updated often stays poisoned until software
rewrites it, which was accepted.

A later review, with the engine's specification and microarchitecture,
worked cases through the points where the specification changed the plan
(admission in a frame's first cycle, one ``STATE_POISON`` event per update,
rows outside the state region, the refusal after reset, ``TENANT`` clearing
credits, the 2048 x 39 store macro). It found A6 and A7.

.. list-table:: Adagrad engine plan and specification
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - An update admitted during a walk of its region reads its word before the walker reaches it, and the walker then overwrites its step.
     - data corruption
     - ``INIT`` and ``WRITE`` are fences. No update of an Adagrad table is admitted while one runs, and the command first waits for earlier updates to write their words.
     - ``ada_fence``, ``ada_stress``
   * - A2
     - U1 reads an uncorrectable word and is answered POISON, and U2 four cycles later takes U1's sum by forwarding, so a wrong payload is applied and the error disappears.
     - data corruption
     - A poison bit travels with every forwarded or queued state value, and an update that takes it is answered POISON, writes nothing and logs ``STATE_POISON``.
     - ``ada_rows``, ``ada_state``, ``ada_state:prove`` (``make formal``)
   * - A3
     - A stepped update is forwarded and the cache answers POISON, but m advanced at admission, so a host that replays the update advances m twice.
     - data corruption in the models
     - POISON or DECERR on a stepped update means the weights are unchanged but the step stays, and hosts must not replay.
     - ``ada_rows``, ``ada_stress``, ``ada_sys``
   * - A4
     - 95% of the payload port needs 24 rows held at most 101 cycles each, and the planned stages take about 105.
     - target missed
     - The engine has 48 buffer rows (40 for admitted updates), a 64-entry flight queue and a scalar queue entry for each admitted update.
     - ``ada_perf_update``, ``ada_perf_hot``
   * - A5
     - A reset between an update's state write and its payload leaves state and weights in disagreement.
     - data corruption after reset
     - The store's contents are unknown after any reset, and software initialises them or restores state and weights together.
     - ``ada_reset``
   * - A6
     - A request in the first cycle after reset is refused as NO_CREDIT while its payload is taken, so every later update takes the wrong payload, the request gets no response and a credit is lost.
     - data corruption, lost response, credit leak
     - The request is taken in the first cycle after reset, as the cache does, and the refusal is dropped.
     - ``ada_reset`` and ``ada_reset_layout`` send an update with its payload in the first cycle after every reset, also on the synthesized netlist (``make pnr-gate-ada``)
   * - A7
     - Credits of any tenant but the current one are dropped and a ``TENANT`` write clears them, so the first request after a switch waits for ever.
     - hang
     - Each tenant has a saturating response-credit count, spent only by the tenant in ``TENANT``, and a ``TENANT`` write clears none.
     - ``ada_rsp_credits`` (credits granted before ``TENANT`` is written, and a switch away and back), ``ada_credit:prove`` and ``ada_credit:saturate`` (``make formal``)

The later review also settled these smaller points in the specification:

* A stray response has no credit behind it, so it is dropped and logged as
  ``RSP_STRAY``. A response that settles a request forwarded in the same
  cycle takes that request's stepped flag (``ada_issue``, ``ada_rsp_stray``,
  ``ada_rows``).
* A credit returned by the row server that was never spent is logged as
  ``CREDIT_SURPLUS`` in both engines, with the counts held
  (``ada_credit_surplus``, ``pool_first_cycle_own_credit``).
* The forwarding condition is stated once, as "the earlier update writes at or
  after the later one's read", the only form that is right at a spacing of
  eight cycles.
* ``ECC_CORRECTED`` is write-clear, so a write to it clears it without
  PSLVERR (``ada_csr``).
* The register table's ``TENANT`` entry agrees with A7.
