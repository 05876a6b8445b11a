=============
Design review
=============

The plan was reviewed before design by readers who had no part in it, working concrete cases through it. A second reading of the plan later added the cases S1 to S5. Each case below changed the plan. The last column names the tests that cover each case. Where a test fails because its feature is not built, it says so.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A flushed line's write waits for a tracker with no same-line entry, a load of the line sends a read that passes it, and the fill installs old bytes as clean. A re-read dirty victim fails the same way.
     - high
     - Every request for a line travels one in-order queue per slice and link pair, and the same-line check runs at the queue head against the write trackers.
     - top_r1_flush_read_order, link_large_reread_1, message model
   * - R2
     - A system-scope atomic writes back line L and waits for the acknowledgement, a store of another context lands in L meanwhile, and the atomic then drops L with the store's bytes.
     - high
     - Writeback and invalidation are one tag-pipeline operation, and the far atomic follows behind the write under the same-line rule.
     - top_r2_sys_atomic_store and the protocol models (make model)
   * - R3
     - A fill stamped with an old generation lands full-valid after the scrub passed its set, and the line comes back to life when the generation wraps.
     - high
     - Full-valid is written at allocation, the fill writes only data, and the scrub clears full-valid on pending frames too.
     - top_r3_fill_generation_wrap, slice_gen_wrap, pipeline model
   * - R4
     - A release of context 3 arrives while a running pass holds its summary bits, finds nothing and completes before the pass flushes its bytes. A shared line still counted in the shared counter fails the same way.
     - high
     - Releases of one context complete in acceptance order. An empty release skips only the scan and still flips and drains its own and the shared counters.
     - top_r4_release_during_pass, scope_large_second_during_pass, scope_large_shared_after_pass, and the protocol models (make model)
   * - R5
     - A write times out and its tracker is freed. The line is written again, and the home applies the second write and then the late first one.
     - high
     - A timed-out tracker answers its requester but stays held, with its same-line entry, until the late answer arrives.
     - top_r5_late_write_answer, link_large_late_rewrite_1, and the protocol models (make model)
   * - R6
     - A reset in mid-traffic leaves the socket holding old messages. Credits go out of step, and an old acknowledgement matches a reused tracker.
     - high
     - Link-reset handshake. Credits stay at zero until the socket's reset acknowledgement, and completions before it are dropped and counted.
     - top_r6_reset_with_answers_pending, top_reset_during_flush, link_large_reset_1, and the protocol models (make model)
   * - R7
     - Ports keep every lookup slot busy, the scrub never completes a pass, and an acquire waiting on the generation window hangs.
     - high
     - The scrub takes at least one slot in 16 while a pass is due, and takes priority with a bounded port share while an acquire waits on it.
     - top_r7_acquires_under_hits, scope_large_acquire_window, and the protocol models (make model)
   * - R8
     - The scrub or a range invalidation drops a clean pending frame, a later miss allocates a second frame, and two ways hold one line.
     - high
     - Nothing invalidates a pending frame. The scrub only clears its full-valid, and a range walk revisits it after the fill.
     - top_r8_pending_frame, slice_range_walk, and the slice checker that no set holds one address twice, and the protocol models (make model)
   * - R9
     - A victim writeback or write-through fails, but the next release reports ok because only pass writes set its status.
     - medium
     - Each context epoch and the shared epoch keep a sticky status that the draining release reports.
     - top_r9_sticky_status, scope_large_eviction_failure
   * - R10
     - With one output register per slice, the slice-to-link crossbar saturates near 75% per link, below both throughput targets.
     - high
     - One queue per slice and link pair, at least 32 deep, and at most 3 cycles from an acknowledgement to the next write.
     - top_perf_release_busy_mixed_large and top_perf_read_miss_large, which meet both targets (see the README)
   * - R11
     - Allocation and fill both write the tag, so misses cap at half a line per cycle per slice.
     - high
     - Full-valid and generation are written at allocation, and the fill writes only data.
     - top_perf_read_miss and top_perf_read_miss_large, which meet the target (see the README)
   * - R12
     - MSHR life of about 157 cycles against a 160-cycle limit leaves no margin for the read-miss target.
     - medium
     - Crossbars registered once, trackers freed on acknowledgement without waiting for the table read, 12 cycles of bridge overhead per miss.
     - top_perf_read_miss_large and top_perf_read_miss_hard_sets_large, which meet the target with little to spare (see the README)
   * - R13
     - A 42-bit compare per write tracker and crossbars registered on both sides exceed the unit flop budgets.
     - high
     - A 20-bit hash in the link and the inbound unit, and crossbars registered once.
     - make synth, flip-flop counts per unit
   * - S1
     - INV_RANGE finds an evicted line absent and completes while that line's writeback is still in flight, so the old write lands on a reused page.
     - high
     - After its walk, INV_RANGE flips and drains the counters of every context and the shared counter, leaving their sticky status alone.
     - scope_large_range_waits, top_s1_inv_range_evicted on both builds, and the protocol models (make model)
   * - S2
     - A system-scope store over another context's dirty bytes is counted only against the storing context, so the other context's release completes while the write is in flight.
     - high
     - Such a write-through is counted against the shared counter, which every release drains.
     - top_s2_sys_store_over_dirty, and the protocol models (make model)
   * - S3
     - A lost write acknowledgement holds its same-line entry, and a later write to the line waits aside with no tracker and no age, so every later release hangs.
     - high
     - Requests are aged from their entry into the link, waiting ones included. An expired request that was not sent is discarded and answered with SLVERR or timeout status.
     - top_s3_lost_ack_same_line, link_large_mass_expiry_1, and the protocol models (make model)
   * - S4
     - A failed write of a shared line is reported by the one release that drains its shared epoch, and the line's other writer later reports ok.
     - medium
     - A failed shared write is recorded in a sticky field of every context, cleared by that context's next release. A release does not take the drained shared epoch's status, so no context hears of the failure twice.
     - top_s4_shared_failure, scope_large_shared_failure, scope_large_shared_failure_once, and the protocol models (make model)
   * - S5
     - Summary bits outlive dirty lines, so a release with nothing dirty runs a 64-group pass and misses the 24-cycle target.
     - medium
     - Each slice counts dirty unshared frames per context and shared dirty frames, and a release whose counts are zero skips the pass.
     - top_s5_empty_after_flush, top_perf_empty_release, and the protocol models (make model)

Review of the later units
=========================

A second review, again by a reader who had no part in the design and saw only the requirements and the two specification documents, worked cases through the changes that added atomics, the control unit, the inbound unit, the link's timeout rework and the crossbar queues. It reported the cases T1 to T18. Where the fix column says open, the case stands in the README's known issues. The reader worked no case against the age ticks, the per-set ordering of atomics, the summary snapshot or the queue head register, because the documents describe them only briefly.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - A system-scope atomic's writeback is answered ERR, or times out and its late ACK frees the same-line entry, and the far atomic queued behind it is then sent.
     - high
     - The slice marks the writeback ahead of a far atomic, and the link discards the far atomic and answers it as a timeout when that write is answered other than ACK, times out or expires unsent.
     - top_far_atomic_failed_writeback on both builds, whose third case holds every write tracker of the link
   * - T2
     - A system-scope atomic meets a pending fill of its line, the home serves the read before the ATOM, and the fill installs the old word, which a later device load returns.
     - high
     - A system-scope atomic to a pending frame waits in the retry queue until the fill releases its MSHR, then writes back, drops and sends.
     - slice_sys_atomic_pending, top_t2_sys_atomic_pending_fill
   * - T3
     - A read answered with ERR or timeout leaves its frame full-valid with old data, and the next load hits it.
     - high
     - A failed fill takes one tag write that clears full-valid, so only the dirty bytes stay valid.
     - slice_fill_errors, which loads the line again after the failed fill
   * - T4
     - A device atomic waits on its fill, a store of another context lands in the pending frame, and the fill rule gives the atomic an old value that loses the store.
     - medium
     - An atomic never joins a waiting list. It waits for its MSHR's release in the retry queue and replays on the merged line.
     - top_atomics_pending_and_poisoned, top_atomics_races
   * - T5
     - Large build at TIMEOUT 64 with a silent home: two slice queues feed one link at two requests per cycle, timeout answers leave at one per cycle, and the last read is answered at an age of 128 against the 96-cycle bound.
     - medium
     - Each link takes the fill-answered and write-answered requests into its queues at most T/8 - 4 ahead of one per cycle, discards one unsent request of each class per cycle, oldest first, and a late answer to a tracker already answered no longer holds up its timeout engine. The slice's fill engine answers a failed fill's first waiter in the cycle of its tag write and bank step, so the refusals leave the slice at one per cycle, as good fills do.
     - link_large_one_link_expiry_1, link_large_one_link_expiry_mixed_1, link_large_mass_expiry_short_1 and _2, and top_t5_mass_expiry_one_link on both builds. The link tests leave 14 and 18 cycles of the bound to spare over two links, and 21 and 7 when both slices feed one link with reads only and with mixed requests. At the top level the slowest refusal reaches the GPU port 78 cycles after its RD on the small build, and 73 cycles after its RD (94 after its paced entry for a read never sent) on the large one, within the test's 96 cycles plus 12 of the bridge's own.
   * - T6
     - An answer that reached the completion buffer inside T waits behind other fills, and the timeout fill overtakes it, so a request answered in time is reported as timed out.
     - medium
     - None needed. The case does not arise in the RTL. A read completion frees its tracker by its table read in the cycle it arrives, and a write completion frees its tracker by its lookup one cycle later. A tracker expires no earlier than T + 1 cycles after entry, and the timeout engine of a class waits in any cycle in which a completion of that class reads the table, and never answers a write tracker under lookup. A freed tracker is never answered by the engine, so its fill keeps its own status however long it waits. The interface specification now states the rule.
     - link_large_answer_at_timeout_1 and _2, which time answers from three cycles before T to two after while fills back up; the link bench fails any timeout for a request whose answer arrived before T, top_t6_answer_near_timeout
   * - T7
     - A host request in flight across a reset of the bridge alone is answered under the next handshake, and the stale HWR_ACK matches a reused host tag.
     - high
     - A host request that arrives before the link has taken the LRST_ACK of its current LRST is dropped, as Link reset states.
     - top_host_reset, top_host_lrst_replay
   * - T8
     - The LRST sequence number must survive rst_n, which conflicts with the rule that reset clears every control flop, stays X when the netlist is started from X, and after a power cycle matches a stale LRST_ACK one time in 256.
     - medium
     - The sequence number is gone and every control flop is reset. The socket must answer every LRST within 512 cycles, and the first LRST after a reset waits as long, so an acknowledgement of an LRST from before the reset arrives while the link still drops every LRST_ACK (interface specification, Link reset). A rule that a reset of the bridge reaches the socket and flushes the link was not chosen, because the bridge can be reset alone and the link has no reset signal.
     - link_large_stale_reset_ack_1 and link_small_stale_reset_ack_1 for the replay, link_large_reset_edges_1 and link_small_reset_edges_1 for acknowledgements of cut handshakes at the bound (late in the next quiet period, early in it, in reset and across a second reset), top_reset_phases, top_reset_stale_acks and top_host_lrst_replay on both builds, and the gate-level run from X
   * - T9
     - The host-access slave is not reset with the bridge, and an R or B from before the reset is taken for a new transaction that reuses its ID.
     - medium
     - The interface specification now requires the slave to be reset with rst_n.
     - top_host_stray_answers covers answers with no transaction outstanding
   * - T10
     - A device-scope release fence completes at once with status ok, yet it is the first release of its context after a shared-line failure, which it must report and clear.
     - medium
     - Only system-scope releases report and clear the failure. A device-scope operation completes at once and never enters the release path, and the interface specification now says so.
     - top_scope_device_ops, and top_t10_device_release_owed_failure, which runs device-scope operations and an ACQ after a shared-line failure and then a system-scope release that reports it
   * - T11
     - Two merged releases of one context complete together, and the rule does not say which of them reports a shared-line failure owed to the context.
     - low
     - Every release merged into the pass gets the pass's status and lines, so each reports the failure, as the interface specification now states.
     - top_t11_merged_releases_shared_failure
   * - T12
     - With the completion queue full, a command release waits to post, and a later shader fence of the same context waits behind it on software reading CMPL_DATA.
     - medium
     - A command leaves the command queue only with a completion-queue entry reserved for it, so a finished command never waits in the release queue to post and shader fences never wait on software. The interface specification now states it, and the control unit's checker asserts that a command completion never waits.
     - top_ctrl_queues_full, which fills the completion queue, checks that the next command does not run, and completes a shader fence of its context meanwhile
   * - T13
     - Two error reports arise in one cycle on one link, and their order in ERR_INFO is not stated.
     - low
     - The interface specification now gives the order: an error answer, a report held from the cycle before, a write tracker's timeout, a read tracker's timeout, the expiry of an unsent read or far atomic, and the expiry of an unsent write.
     - top_ctrl_error_same_cycle_large covers reports of two links in one cycle. link_large_error_order_1 and link_small_error_order_1 bring errors of one link together in one cycle, sweeping an ERR answer cycle by cycle across each kind of timeout and across two write timeouts in a row, and check every report against the stated order. Every pair of sources meets except a read tracker timeout with an unsent read expiry, which the link never answers in one cycle, and the two unsent expiries meet only on the large build, where they come from two slices.
   * - T14
     - A device atomic to a line marked poisoned is not listed in the Responses table.
     - medium
     - An atomic to a poisoned line answers SLVERR and is not performed, as the interface specification now states.
     - top_atomics_pending_and_poisoned
   * - T15
     - A doorbell during the init walk changes the free-entries field of STATUS, which the specification gives as a fixed value until init is done.
     - low
     - The interface specification now says that the command queue fields of STATUS count commands rung during the init walk.
     - top_t15_status_during_init
   * - T16
     - A request that arrives just after TIMEOUT is lowered may wait for a tick of the old period.
     - low
     - The age tick restarts from zero when the phase is past the new value, so the next tick comes within one new period.
     - top_ctrl_timeout_change
   * - T17
     - A load after a write that failed or timed out returns home bytes, which the load rule does not allow for.
     - low
     - The interface specification now says that a byte whose write failed or timed out may be read back as the home socket holds it.
     - top_t17_load_after_failed_write
   * - T18
     - Where a compare-swap's old value sits on R and in the DATA answer is not stated.
     - low
     - The interface specification now places a compare-swap's old value at the compare value's lanes on R and at atom_offset in DATA, with the upper half undefined.
     - top_t18_compare_swap_lanes

Review of the aside queue
=========================

A third review, by a reader who had no part in the design and saw only the requirements and the specification, worked cases through the aside queue for requests that wait on their line (the interface specification, Waiting requests and other lines) before it was built. It reported the cases A1 to A8. The reader also worked same-line order as a slot empties, a full aside, hash collisions, ageing and discard order, late answers, reset with requests aside, credits and trackers running out, the flip-flop and macro estimates, the read-miss and release targets and the timing of the pop, and found no fault there.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - A1
     - The aside head register loads the rows' RAM output. When the next row to be read was written in the cycle before the aside head leaves, the RAM returns that row's old contents, because a read and a write of one row in one cycle read the old data. The aside head then holds a request that left long before (sent again, with old write data) or unknown bits, and the new request is lost.
     - high
     - The rows are a ``bth_ram_queue``, which counts a row as stored only from the cycle after its write. In this case the aside head stays empty for one cycle and loads the new row in the next. No flip-flops are added.
     - link_large_aside_ack_sweep_1 and link_small_aside_ack_sweep_1 (the ACK of the write that holds the aside head moves over 20 cycles across the stand-aside of the next request, with the macro models' unknown read data), and the copy of the rows in the aside checker
   * - A2
     - A marked write leaves the aside head in the cycle its far atomic stands aside. The write counted as its slot's last entry and set the head fence, while the atomic took the old head fence into its slot, so a failed writeback no longer stopped the atomic.
     - high
     - The fence follows the position of the atomic. A write that leaves the aside head fences the next aside head when its slot holds more than the write or its atomic stands aside in that cycle, and the slice head otherwise (the architecture note, Requests that wait). The checker asserts that every fence is taken by a far atomic.
     - link_large_aside_fence_race_1 and link_small_aside_fence_race_1 (the atomic reaches the head from 1 to 24 cycles after its writeback, across the writeback's departure from the aside head, with the writeback answered ERR in every other round: the atomic must never be sent then, and must be sent in the other rounds), and top_far_atomic_fence_hot and top_far_atomic_fence_hot_sparse at the top level. The message model does not yet include standing aside.
   * - A3
     - A later far atomic of the line that stands aside overwrote the slot fence of an earlier atomic still waiting, so the earlier one was sent after its failed writeback.
     - high
     - Only the atomic that claims a slot while the slice head fence is set writes the slot fence, and the fence ends with that atomic. A later atomic of the line carries no fence.
     - link_large_aside_fence_race_1, link_small_aside_fence_race_1, link_large_aside_fence_once_1 and link_small_aside_fence_once_1, and at the top level top_far_atomic_fence_hot and top_far_atomic_fence_hot_sparse (several ports run far atomics of four hot lines that device stores dirty again, with writebacks and far atomics answered ERR, and every failed writeback must refuse exactly one atomic).
   * - A4
     - A marked write that expires unsent at the aside head set no fence, so its far atomic, which expires up to one age tick later, was sent when the line freed in between.
     - high
     - A marked write discarded unsent sets a failed fence, at the slice head or the aside head alike.
     - link_large_aside_fence_tick_1 and link_small_aside_fence_tick_1 (writeback and atomic pushed in consecutive cycles at every phase of the age tick, behind a far atomic answered between 250 and 280 cycles at T = 256, 64 rounds)
   * - A5
     - No rule cleared a fence, so a fence left from a failed writeback refused a later far atomic of the line, or of a line with the same hash, that had no writeback.
     - medium
     - Each fence applies to exactly the next request to leave its place and ends when that request leaves, or when its write is acknowledged. The interface specification now says that the refusal belongs to that one far atomic.
     - link_large_aside_fence_once_1 and link_small_aside_fence_once_1 (after each refusal, far atomics of the same line and of a line with the same hash must be sent and answered, with the writeback leaving the slice head in even rounds and the aside head in odd ones)
   * - A6
     - The fallback of one aside pop per two cycles, with the intake limit unchanged, answers expired requests after the timeout bound at T = 64.
     - medium
     - No fallback. The aside head leaves at up to one request per cycle, as the interface specification now states, and its pop selects the RAM's read address as the slice queue's pop does.
     - link_large_aside_expiry_1 and link_small_aside_expiry_1 (T = 64, four lines whose writes are never answered and a read of them every cycle from each slice, so every read expires aside, every answer within 1.25 T + 16 and 8 cycles)
   * - A7
     - The latency bound could not be checked. j counted writes of the line while the wait is by hash, other responses on R, other fills of the slice and release passes were not excluded, and a request behind another line aside was bounded by that request's bound, which a write does not have.
     - medium
     - j counts the writes and far atomics of the line hash. The conditions exclude other responses waiting for R, other fills of its slice and release or acquire passes. Behind requests of other hashes aside, the bound counts from the cycle the last of them leaves the aside.
     - top_atomic_latency_other_lines and top_atomic_latency_other_lines_large check the bound for free lines (j = 1) behind a chain of another line and behind writes of another line. top_atomic_latency_chains and top_atomic_latency_chains_large check it for chains of up to four far atomics of one line and for a far atomic behind its own writeback (j up to 4). top_atomic_latency_writes_ahead checks a request behind up to 32 writes of its line (j up to 33), top_atomic_latency_full_aside free lines behind 31 and 32 requests aside, top_atomic_latency_same_hash another line of the same hash, top_atomic_latency_four_hashes a start moved by older requests aside, top_atomic_latency_busy_link a busy link and top_atomic_latency_long_home a home latency of 400 cycles, each with its _large form.
   * - A8
     - The line hash was not defined, so a testbench could not pick four lines of distinct hashes, a fifth, or two that collide. The row in Where requests meet did not say that a request passes only while there is room aside.
     - low
     - The interface specification, Tags, gives the hash (L[19:0] xor L[39:20] xor L[41:40]) and a pair that collides, and the row now says "while there is room aside".
     - link_large_aside_full_1 and link_small_aside_full_1 (four held hashes fill the slots and the 32 rows and a fifth waits at the head, and lines of other hashes pushed while there is room must be sent within 8 cycles), link_large_aside_reset_1 and link_small_aside_reset_1 (the same with resets), and the colliding lines of the A5 tests

The aside queue's proof (the model-checking note, Fault found: two marked writes in one cycle) later found a case the review had not listed. Two marked writes of different lines can leave one slice and link pair in the same cycle, one from the aside head and one from the slice head, one sent and the other discarded. Both fences took the status of the slice head's write, so the far atomic behind the aside write could be sent after that write had expired unsent, or refused after it was acknowledged. Each fence now takes the status of its own write. link_large_aside_fence_pair_1 and link_small_aside_fence_pair_1 sweep a marked write of another line over the cycle in which a marked write expires at the aside head, and the proof job link_aside_fences shows the rule at four rows. At the top level, top_far_atomic_fence_pair_aside sweeps a marked write that leaves the slice head, one cycle per round, across the window in which a marked write of a colliding line expires aside. The ports cannot show the round in which both leave in one cycle. top_far_atomic_fence_pair_head discards a marked write at the slice head while the answer that frees an older marked write aside is swept in time. Because the write aside is the older one, it is sent before the other expires or expires itself, so that test covers the pair with the aside write sent only in nearby cycles.


The seed sweep found another case that no review had listed, in the release order. A REL_ACQ's release drains a failed writeback of its context, takes the failure into its own status and clears the context's sticky status, and its completion then waits for its acquire. A plain release of that context accepted in that wait had its own work done at once and completed with ok status ahead of the REL_ACQ, so nothing had reported the lost store when it completed. Releases of one context now complete in acceptance order with REL_ACQ included, and a release of all contexts that waits for a REL_ACQ holds the later releases of every context, because it may have drained a failure of any of them (interface specification, Releases and acquires). top_random_link_errors_seed64 and _seed84 (the sweep's seeds), top_rel_acq_holds_later_release, top_rel_acq_all_holds_other_contexts and top_rel_acq_spares_other_context on both builds, the scope tests rel_acq_order, rel_acq_all_order, rel_acq_other_ctx, rel_acq_all_chain and rel_acq_cross_source on both builds, and the slots proof (scope_slots:prove, which pairs a REL_ACQ with a later plain release) cover it.

The range walk's proof (the model-checking note, the range walk) found a case that no review had listed. INV_RANGE reported the status of the epochs that its own flips ended. When a release flipped a counter before the walk did, a write that the walk drained sat in the epoch the release ended, so the release reported the failure and the walk's flip reopened that epoch with a clean status. INV_RANGE then completed with ok although a write it drained had failed. Taking the old epoch's status at every flip instead would report failures answered long before the command, which the epoch keeps until it reopens. The walk now takes the worst acknowledgement of any counter that reaches the engine between its start and its completion, and the interface specification (Range invalidation) states which writes it waits for and which answers its status counts. The scope tests range_after_release_flip, range_skips_earlier_failure and range_counts_later_failure on both builds, the random scope tests with their two-sided status check, the checker's a_walk_status and the range walk's proof (scope_walk:prove, and the status search scope_walk_status) cover it.

Faults fixed in release 1.1
===========================

No review listed the cases below. They were found after release 1.0 and fixed in release 1.1, and each is shown by a directed link test that failed on the design of release 1.0. They continue the numbering of the aside queue cases because they lie on the same request side of the link.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - A9
     - Large build at T = 64. A write expires unsent, aside or at its slice queue head, while 40 younger writes of the other slice time out on the wire in the same ticks. It is answered up to 109 cycles after entry against the bound of 96, because tracker timeouts took the write answer path ahead of unsent writes and the timeout engine searched its trackers by index, not by age. With younger reads of its own slice discarded as well, the answer came 110 cycles after entry.
     - high
     - Each answer path now answers in entry order to within one tick. An expired tracker keeps counting ticks up to an age of 21, and the engine searches only the oldest age present. An engine gives way for a cycle to an unsent request that is at least as old as its age group and finds the path taken. When both engines want the fill path, the older group goes first. A slice gives its one discard of the cycle to an expired write aside ahead of an expired read at its slice head. Completion credits are held while write completions keep an unsent write from its path. The link checker asserts the bound for every timeout answer.
     - link_large_aside_write_expiry_other_1, _head_1 and _both_1, link_large_aside_write_expiry_other_slow_1 (T = 256, 120 writes), link_large_one_link_expiry_1 and _mixed_1, and at the top level top_t5_mass_expiry_one_link, top_random_link_errors, top_random_lost_answers and top_perf_read_miss on both builds
   * - A10
     - Two slices on one link. A far atomic of slice 0 stands aside behind a write of its line, and slice 1 pushes writes of other lines with the same line hash. Each time the hash frees, the round robin grants slice 1's next write, because slice 0's own head sent on the write channel in the meantime, and the atomic waits another round trip. The specification's j did not count those writes, and the atomic was answered up to 250 cycles past the answer bound.
     - high
     - A write or far atomic is not sent while another slice has an older unexpired request of its line key at its aside head or slice head. Age comes from the stamps, and equal stamps are ordered by arrival at the heads (a flop per pair of heads of different slices), then by slice, so the order is total and no two requests wait for each other. Reads are not held. The interface specification (Waiting requests and other lines) now counts in j the older writes and far atomics of the hash that wait in the other slice. The issue checker asserts the order (``a_write_key_order``).
     - link_large_aside_other_writes_1 (32 rounds, 2 to 9 writes of the other slice, each slice in turn the waiting one), and the proof ``link_aside_two_progress`` (model-checking note, Aside queue at two slices)
   * - A11
     - Two slices on one link at T = 64. Slice 0 pushes a far atomic and slice 1 a write in every cycle for 32 cycles, and all of them expire on the wire together. The intake limit passed both classes at one per cycle each, but far atomics time out on write trackers, whose engine answers writes and far atomics together at one per cycle. The last timeout answers left 97 and 98 cycles after entry, past 1.25 T + 16.
     - medium
     - The crossbar counts a far atomic against the intake of both answer classes, fills and write answers, and a link queue opens only when every class of its request is open. The interface specification (Timeouts) states the two counts.
     - link_large_atomic_write_expiry_1 (T = 64, 16 to 48 far atomics and as many writes), and the intake check of every link test

Faults found after release 1.1
==============================

No review listed the cases below. They were found after release 1.1, and each is shown by a test or a timing check that failed on the design of release 1.1.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - P1
     - A load of line 0x1400000 is answered POISON and SLVERR. The host rewrites the line, and a system-scope acquire completes. The same load is refused again with SLVERR and sends no RD, because the compare stage refuses a marked hit before it looks at the generation, and a fetch into the frame keeps the mark.
     - high
     - A marked line refuses loads and device-scope atomics only while it is current or dirty. A stale clean marked line is fetched, and the fetch clears the mark, which a poisoned answer sets again.
     - top_poison_clean_refetch and top_poison_partly_dirty_refetch (both builds), slice test poison_refetch, top_random_link_errors on its registered seeds, and the messages model's poison configuration
   * - P2
     - Small build, SCRUB 3. Fourteen acquires wait for the scrub window and complete together. An empty release of another context, accepted one cycle after the last of them, completes 25 to 27 cycles after acceptance, behind their completions.
     - medium
     - Completions are posted by rank: device-scope operations and releases that found no release of their contexts outstanding, then other releases, then acquires and range invalidations, oldest first within a rank.
     - top_empty_release_behind_acquires and top_device_op_behind_acquires (both builds), scope tests acquire_burst and empty_batch, the checker's a_empty_release_bound and a_device_scope_bound, and the proof ``scope_slots_prove``
   * - P3
     - Large build, 3,200 random read misses at 128 outstanding per port. An entry starves owing 7 releases, and a queue head ahead of it, which had not starved, starves later and takes the MSHR kept for it, so the entry sees more releases than its bound.
     - medium
     - An entry that starves starves every waiting entry ahead of it as well, so an MSHR is kept for each of them.
     - top_read_miss_retry_bound_seed151_large, slice tests slice_retry_pressure_order_seed103 and _seed107, ``make sweep-retry``, the checker's a_starved_release_bound, and the proof ``retry_bound_bound``
   * - P4
     - A release of 2,048 random lines, half per socket. The scan visits groups in ascending order, so both slices feed one link's groups while the other link idles, and a last writeback that shares its 20-bit line hash with a recent write waits for that answer. The weaker link's write channel is busy 76% to 85% of cycles.
     - medium
     - The scan visits groups with the socket bit varying fastest, and the link's same-line check compares a 32-bit key of the line address.
     - top_perf_release_busy_random (both builds) and ``make perf-sweep``
   * - P5
     - Each unit's ports were budgeted 0.2 of the period on both sides, so a path between two units was signed off against 1.6 periods, and ``rst_n`` had a false path, so outputs fed from cleared flops through the grant logic settled untimed.
     - high
     - Port budgets that add up to one period at every boundary, with a driving cell and a load, ``rst_n`` asserted synchronously and timed through the clears, and the link's valids and the scope-operation ready gated by the reset. The slice takes room bits in place of the slice-to-link crossbar's ready and keeps its responses in two-entry queues, so that its layout meets setup against these budgets.
     - ``make port-budgets`` and ``make reset-paths``, which fail on the constraints and netlists of release 1.1, and the unit layouts
   * - P6
     - Small build. Empty releases of contexts 5, 4, 7, 2, 1, 3, 0 and 6 are accepted on consecutive cycles. The last seven groups flip the shared counter together and are ready together, and a round-robin pick in context order completes context 4's release, accepted second, 26 cycles after acceptance. In the large build, sixteen such releases in shuffled orders took up to 27 cycles.
     - medium
     - Context groups complete oldest first by the cycle they started, and groups that a lead release started empty go ahead of all others until a write they must drain reaches their counters (P8).
     - scope tests empty_shuffled, empty_among_rel_acq and empty_after_all (both builds), the checker's a_empty_release_bound with one watch per context, the top-level tests top_empty_release_burst and top_empty_release_mixed_queue (both builds), and the proof ``scope_release_bound``
   * - P7
     - Large build. A release of 2,048 consecutive lines runs beside a counter that every port increments with system-scope atomics. One release line of slice 1 shares its 20-bit line hash, but not its line, with the counter's line in slice 0, whose far atomics stand aside one round trip each. The link's order between slices holds the writeback at its slice head behind those atomics, the slice-to-link queue fills and slice 1 stops, so the weaker link's write channel is busy about 40% of the release instead of about 85%.
     - medium
     - The order between slices compares the 32-bit line key, as the write trackers do, so only writes of lines that share a key wait for each other across slices.
     - link test key_twin_writes, top-level tests top_release_beside_counter_large and _more_large, the checker's a_write_key_order and the proofs of ``link_aside_two``
   * - P8
     - Small build, every write acknowledged 144 cycles after it leaves. Releases of contexts 7, 1, 5, 2 and 6 are accepted while each one's own system-scope store is still on its way. Their groups start with both counters empty, so they are marked to go first, and the stores reach the counters in the start cycles or later. The groups drain those writes and become ready in the same cycles as the groups of empty releases of contexts 0 and 4, and being older they complete first. Context 4's release completes 25 cycles after acceptance. In the same test on the large build (top_empty_release_after_stores_large) the empty release of context 3 completes 26 cycles after acceptance.
     - medium
     - A group loses that mark when a write it must drain reaches its own or the shared counter in its start cycle or later, which is any write of the counter until the group's flip and a write stamped with the old epoch after it.
     - scope test empty_beside_late_writes (both builds), top-level tests top_empty_release_after_stores and top_empty_release_after_stores_sweep (both builds), and the checker's a_empty_release_bound
   * - P9
     - Large build, 6,000 random read misses with every RD answered after 144 cycles, address set 110, which sends 52% of its lines to slice 0 and 48.5% to link 1. The ports stall on full queues toward slice 0, so slice 1 runs with MSHRs idle, and each slice allocates its MSHRs in port order, so link 1 gets only its share of them. Link 1 reaches 78.7%, and 8 of address sets 1 to 240 fall under 80%.
     - medium
     - Each port's loads behind its heads form one pool of 22 per slice, which the loads of one slice may fill, and each slice moves up the oldest load for the home link it took fewer loads for over the last 64 cycles, at most twice in a row past an older load.
     - top_perf_read_miss_hard_sets_large and _2_large (sets 110 and 177), ``make perf-sweep PERF_SWEEP_SETS=240``, the crossbar checker's a_link_order and a_pass_bound, and the crossbar unit test

