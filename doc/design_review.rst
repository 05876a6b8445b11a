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
     - top_perf_release_busy_mixed_large (88.5% busy)
   * - R11
     - Allocation and fill both write the tag, so misses cap at half a line per cycle per slice.
     - high
     - Full-valid and generation are written at allocation, and the fill writes only data.
     - top_perf_read_miss and top_perf_read_miss_large, which miss their target (see the README)
   * - R12
     - MSHR life of about 157 cycles against a 160-cycle limit leaves no margin for the read-miss target.
     - medium
     - Crossbars registered once, trackers freed on acknowledgement without waiting for the table read, 12 cycles of bridge overhead per miss.
     - top_perf_read_miss_large, which misses its target (see the README)
   * - R13
     - A 42-bit compare per write tracker and crossbars registered on both sides exceed the unit flop budgets.
     - high
     - A 20-bit hash in the link and the inbound unit, and crossbars registered once.
     - make synth, flip-flop counts per unit
   * - S1
     - INV_RANGE finds an evicted line absent and completes while that line's writeback is still in flight, so the old write lands on a reused page.
     - high
     - After its walk, INV_RANGE flips and drains the counters of every context and the shared counter, leaving their sticky status alone.
     - scope_large_range_waits. The top-level test top_s1_inv_range_evicted fails until the control unit is built, and the protocol models (make model)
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
