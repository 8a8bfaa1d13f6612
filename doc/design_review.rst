Design review
=============

The architecture was reviewed before any RTL, and again once the protocol models had run. Each row gives a case that failed, its severity, the fix now in the architecture (or the reason for none) and the test or run that covers it. The protocol models are described in the Protocol models page. The model runs listed here have been made. The testbench tests are named for the test plan and have not been run yet.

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
     - ``top_update_then_lookup``, ``top_update_reserved_victim``, ``top_random_same_row``, slot pipeline model
   * - 2
     - A dirty row is evicted and its write waits. A lookup copies it from the write-back entry, the row is not admitted and is dropped, and the next lookup's AR overtakes the write at HBM.
     - data corruption
     - An AR is held while its key matches a write in the write-back buffer (superseded entries included) or in the tracker, until that write's B. A second AW of a key waits behind the first.
     - ``top_writeback_then_miss_lookup`` with random B latency, the memory model's overlap assertion, row-state model
   * - 3
     - A flush finds a dirty row already evicted by traffic, and reports completion before that row's write has reached HBM.
     - data corruption
     - Completion waits for the B of every write in the write-back buffer or the tracker at the end of the walk.
     - ``maint_flush_under_eviction``
   * - 4
     - A dirty row with an uncorrectable word is evicted, its write is suppressed, and the next lookup returns the old HBM copy as OKAY.
     - data corruption
     - A suppressed write, or one answered with an error on B, poisons its key, and requests to the key return POISON until software clears the record.
     - ``top_dirty_uncorrectable_evict``, ``top_b_error_poison``, ``top_poison_clear``, row-state model
   * - 5
     - One tenant's host withholds response credits, and a flush of another tenant's table waits for the stalled tenant's requests forever.
     - isolation broken, hang
     - Maintenance waits only for requests of tenants in its scope.
     - ``maint_flush_other_tenant_stalled``
   * - 6
     - Sixteen write-back entries held until B drain 0.1 rows a cycle against 0.25 needed, and a slow tenant can hold every entry.
     - target missed, isolation broken
     - Entries hold data only until their W beats are sent, a 64-entry tracker holds keys until B, and entries are under the per-tenant quota.
     - ``perf_update_miss_bandwidth``, ``top_low_weight_writebacks``
   * - 7
     - Payload rows held for a whole update miss cap one tenant at about 19 percent of the read bandwidth, and weighted shares collapse.
     - target missed
     - The payload moves into its pooled response row at issue, which returns the payload credit.
     - ``perf_update_miss_bandwidth``, ``perf_update_miss_shares``
   * - 8
     - The descriptor mux and the address add or row-count compare in one cycle take about 2.3 ns against 2.08 ns.
     - timing not met
     - Cycle 2 holds only the hashes and the descriptor read. The checks and adds run in cycle 3 beside the tag RAM read.
     - ``make synth`` timing report
   * - 9
     - An update miss needs 16 fill-buffer accesses per slot, not 12, and R writes cannot wait.
     - minor
     - The fill buffer is banked so that R writes never wait.
     - ``perf_update_miss_merged``, RREADY assertion
   * - 10
     - A flushed row is updated and then evicted, so two write-back entries match its key and the older one is stale.
     - data corruption
     - Placing a key in a write-back entry marks every older entry of that key superseded in the same slot. Older entries still write in order.
     - ``top_flush_update_flush``, row-state model
   * - 11
     - A lookup's AR is held behind a write whose B returns SLVERR, and is then served with stale HBM data. An MSHR copying from a write-back entry whose victim read later finds an uncorrectable word copies bad data.
     - data corruption
     - If the awaited write fails, the held AR is cancelled and the MSHR completes as a fill error, with POISON for every waiter. An MSHR copying from an entry with an uncorrectable word does the same.
     - ``top_held_fill_write_error``, ``top_wbuf_copy_uncorrectable``, row-state model
   * - 12
     - Poisoned keys stay in the outstanding-write tracker, fill it, and stop every tenant's writes.
     - isolation broken, hang
     - Poisoned keys are kept in a separate poison store with a share per tenant (two at full size), and the tracker entry is freed at B. A poisoning that finds the tenant's share full poisons the whole table until software clears it.
     - ``top_poison_share_full``, row-state model (one share)
   * - 13
     - An update finds an uncorrectable word and is dropped, and the next update of the row takes the forwarded result as valid data.
     - data corruption
     - The forwarded result carries the uncorrectable flag, and an update receiving it is dropped with POISON and writes nothing.
     - ``top_forward_uncorrectable``, slot pipeline model
   * - 14
     - The first response beat leaves before the last beat has been SECDED-checked, so a later beat's uncorrectable word cannot change the status already sent.
     - data corruption
     - The response status in TUSER is valid only on the last beat (TLAST), and the host must not use the row before then.
     - ``top_uncorrectable_each_beat`` (error in each of the four beats)
   * - 15
     - A flush of a stalled tenant blocks maintenance for every other tenant, because one command runs at a time.
     - isolation broken
     - Maintenance holds one waiting command per tenant and one for all. Only the set walk is exclusive, and a command claims it once its own wait has ended.
     - ``maint_flush_per_tenant_wait``
   * - 16
     - A poisoned key is cleared while a clean copy is resident. The copy is later dropped, and lookups then return HBM's older copy after having returned the newer one.
     - data corruption
     - A clear takes effect only once the key has no open MSHR and no pending write, and it drops any clean resident copy of the key.
     - ``top_poison_clear_clean_copy``, row-state model
   * - 17
     - A lookup matches a write-back entry at its read stage, and the entry is written and freed before the slot's write stage allocates the MSHR, which then waits forever.
     - hang
     - A write-back entry matched at the read stage is marked superseded and held for its forward copy at the read stage.
     - ``top_wbuf_match_while_draining``, slot pipeline model
   * - 18
     - A miss is decided at its read stage while the write of its key is being suppressed. The key is poisoned before the MSHR is allocated, so no held AR is cancelled, and the AR returns the old HBM copy as OKAY.
     - data corruption
     - An AR is checked against the poison store when its hold ends, and an MSHR whose key is poisoned completes as a fill error.
     - ``top_miss_behind_suppressed_write``, slot pipeline model
   * - 19
     - An update takes a forwarded result in the cycle where the update ahead of it has its write served, and the result is gone before it is taken.
     - data corruption
     - A forwarded result stays available until the following update has taken it.
     - ``top_update_update_back_to_back``, slot pipeline model
