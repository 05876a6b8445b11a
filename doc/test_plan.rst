==========
Test plan
==========

The bridge is checked at two levels. The top-level testbench (``dv/tb``) drives ``bth_top`` through its GPU ports, scope-operation port, links, host-access master and registers, and compares every response, link message and register read with one transaction-level reference model written from the interface specification. The slice, link, scope engine, scan, port and common units also have testbenches of their own, each with its own model, because their corner cases are hard to reach through the top. Every test is self-checking, starts from random register and memory contents on a fixed seed, and runs with the assertions of the bound checkers (``rtl/checkers``) on.

Top-level tests run on both builds. A test named ``top_x`` runs on the small build, and ``top_x_large`` is the same test on the large build. ``make test`` runs them all, and the tests that fail for now are listed in ``dv/tests/known_failing.list`` with their reasons.

The reference model accepts SLVERR for a load or device-scope atomic of a line whose fill was answered with POISON, because the line stays marked poisoned. It stops accepting it once a system-scope acquire accepted after that answer has completed before the request, if every device-scope store of the line up to the request's answer was written back by a completed release of its context before the acquire. The line is then clean and stale, so the request must fetch it again.

The ``_behind_acquires`` tests aim a burst of 14 acquire completions at an empty release, or at a device-scope release, accepted in the cycle after the last of those acquires. The acquires wait for the scrub window, and the scrub lets them go together. The tests correct their timing from round to round and fail unless at least one round puts the burst within a cycle of its aim, 12 cycles after the release's acceptance or in the cycle of the device-scope release's acceptance. ``top_read_miss_retry_bound`` loads 3,200 random lines with every MSHR busy and runs on one address set in CI. ``make sweep-retry`` runs it on ``SWEEP_RETRY_SEEDS`` address sets (100 by default) and lists those that fail.

``top_empty_release_burst`` queues a system-scope release of every context back to back with nothing dirty, in eight rounds after random idle gaps. On the small build the first round is accepted from cycle 1,474, after the init walk and 900 idle cycles, in the context order 5, 4, 7, 2, 1, 3, 0, 6, and the other rounds take random orders. ``top_empty_release_mixed_queue`` runs 32 rounds on seed 2. In each round two contexts store 8 to 24 lines of their own, and then two or three bursts of RELs, REL_ACQs and the odd release of all contexts are queued on the scope-operation port, each burst a random order of three quarters or more of the contexts. In both tests the reference model decides at acceptance which releases have nothing dirty and nothing in flight, and each of those must complete within 24 cycles. A release does not count as empty if its context has a store that no completed release accepted after its response has discharged, if a line holds such stores of two contexts, if a write of its context is unanswered at its home, or if an open release covers its context (a REL_ACQ or an older release of the context, or a release of all contexts).

``top_release_beside_counter_large`` stores 2,048 consecutive lines (0xE00000 to 0xE007FF) for context 5 from reset and releases them. From the release's acceptance to its completion, every GPU port keeps three system-scope 64-bit ADDs of line 0x3400000 outstanding, with IDs drawn from eight, and with probability 0.3 per cycle adds a device-scope load of a new random line of 0x3600000 to 0x36FFFFF while it has fewer than 12 requests open. Every RD, WR and ATOM is answered 144 cycles after it arrives. The weaker link's write channel (WR only) must be busy at least 83% of the cycles from the release's first writeback to its last in every stream, and every old value of the counter must be one that the reference model allows. The 83% is not a figure of the requirements but the rate that this traffic is known to reach, kept as a floor so that no change makes it slower. Stream s is drawn from seed s. The test runs streams 1 to 4 and ``top_release_beside_counter_more_large`` streams 5 to 12, and ``+streams=`` sets the count.

The reference model judges the status of every INV_RANGE from two sides. It allows a failing status only if a write failed that way while the command ran, and it requires at least the status of every write that was outstanding at the doorbell and failed more than 16 cycles after it. It makes the second check only while fewer than eight operations are open at the doorbell, so that the command leaves its queue at once, because the interface specification does not give the size of the release queue and the model takes it to hold at least eight. A write's expiry is taken to come no earlier than T after the write reached its home, so a test that expects a timeout keeps its link idle.

The ``top_range_status_after_release`` tests send a write-through of context 1 that the home answers after about 1,350 cycles (with ERR, with POISON, or after it expired at T = 256), accept a release of context 1 while it is outstanding, and ring an INV_RANGE over its line 35 cycles later. The INV_RANGE must report the failure as well as the release. The ``_shared`` form first dirties the same bytes by a device store of context 2, so that the write-through is counted against the shared counter. ``top_shared_failure_reported_once`` builds a release X of context 1 that did not wait for a failed writeback of a shared line and completes about 1,400 cycles after its ERR, held by a slow ACK of its own, ahead of a later release Y of context 1 that drained that writeback. X must report link error and Y ok, and the release of context 2 that sent the writeback and the first release of context 3 report it once each. ``top_shared_failure_reported_once_sweep`` runs the same case in 24 rounds, with X completing from just before the ERR to about 40 cycles after it. Where X completes before the ERR, Y must report the failure. Where X completes more than 16 cycles after it, X must, and in between exactly one of the two does.

Three link tests check the age order that the link keeps between slices for requests of one line key. Lines of the two slices share a key only when their line addresses differ above bit 31, so the tests pair a line L of one slice with L xor 1 xor 2^40 in the other, which has the same key. In ``link_large_aside_other_writes_1`` a far atomic, or a load behind a write, waits aside behind a write of L, and the other slice then pushes 2 to 9 younger writes of lines with its key. None of them may be sent ahead of the checked request, whose answer must also meet the bound of the interface specification with j counting older requests only. In ``link_large_key_order_reads_1`` the bridge has one read credit, which the home keeps for 300 cycles, so a read of the key waits at the front of one slice, at its slice head or aside behind a write of its line. A write or far atomic of the key in the other slice arrives later and must not be sent before the read. It reaches its slice head free to go, or it stands aside behind a write of a line with the same hash and another key and is free to go once that write is answered. The four forms reach the four compares of the order (slice head or aside head against slice head or aside head) in 8 rounds each. ``link_large_key_twin_writes_1`` covers lines that share only the hash. Their writes must leave within 8 cycles while far atomics of the other line wait aside in the other slice.

Features and tests
==================

The table follows the sections of the interface specification. Unit tests are named by their prefix, because each runs on several seeds, slices or builds.

====================================  ===================================================================================================================================================================================================================================================================================
feature (interface section)           tests
====================================  ===================================================================================================================================================================================================================================================================================
Builds, ID register                   ``top_regs_reset_values``, ``top_ctrl_register_map``
Device-scope loads and stores         ``top_first_access``, ``top_random_device``, ``top_random_evict``, ``top_random_hot``, ``slice_load_store``, ``slice_evict``
System-scope loads and stores         ``top_random_mixed``, ``top_s2_sys_store_over_dirty``, ``slice_system``
Bursts, strobes, narrow transfers     ``port_unit``, ``top_long_bursts``, ``top_random_w_first``, ``top_random_device``
Responses (DECERR, SLVERR)            ``top_refused_requests``, ``port_unit``, ``top_random_link_errors``
Ordering by ID                        ``top_random_large_ids``, ``top_perf_read_miss_random_ids``, ``top_perf_read_miss_one_id``, ``port_unit``
Device-scope atomics                  ``top_atomics_directed``, ``top_random_atomics``, ``top_atomics_one_location``, ``top_atomics_races``, ``top_atomics_one_bank``, ``slice_atomics``
System-scope and far atomics          ``top_r2_sys_atomic_store``, ``top_sys_atomic_dirty_line``, ``top_atomics_pending_and_poisoned``, ``top_far_atomic_failed_writeback``, ``top_far_atomic_fence_hot``, ``top_far_atomic_fence_pair_aside``, ``top_far_atomic_fence_pair_head``
What a load returns                   ``top_litmus_gpu_to_cpu``, ``top_litmus_cpu_to_gpu``, ``top_r1_flush_read_order``, ``top_rewrite_behind_scan``
Releases and acquires                 ``top_scope_device_ops``, ``top_release_skips_clean_groups``, ``top_release_shared_groups``, ``top_r4_release_during_pass``, ``top_replaced_frame_flush``, ``scope_``, ``scan_``, ``slice_release``, ``slice_flush_replaced``, ``slice_acquire``, ``top_empty_release_behind_acquires``, ``top_device_op_behind_acquires``, ``top_empty_release_burst``, ``top_empty_release_mixed_queue``, ``top_empty_release_store_offset``, ``top_empty_release_store_burst``, ``top_empty_release_store_burst_model``, ``top_empty_release_store_queued``, ``top_empty_release_shared_writes``
Generations and the scrub             ``top_r3_fill_generation_wrap``, ``top_generation_wrap_partial``, ``top_secondary_reads_scrub``, ``slice_gen_wrap``, ``slice_scrub_lead``
Sticky status                         ``top_r9_sticky_status``, ``top_s4_shared_failure``, ``top_s5_empty_after_flush``, ``top_shared_failure_reported_once``, ``top_shared_failure_reported_once_sweep``
Range invalidation                    ``top_ctrl_inv_range``, ``top_ctrl_inv_range_fields``, ``top_s1_inv_range_evicted``, ``top_range_status_after_release``, ``top_range_status_after_release_shared``, ``top_range_status_after_release_poison``, ``top_range_status_after_release_timeout``, ``slice_range_walk``, ``scope_large_range_walks``, ``scope_large_range_after_release_flip``, ``scope_large_range_skips_earlier_failure``, ``scope_large_range_counts_later_failure``
Link messages, credits and trackers   ``link_``, ``top_random_backpressure``
Same-line rule                        ``link_large_same_line_1``, ``top_link_write_after_read``, ``top_s3_lost_ack_same_line``
Waiting requests and other lines      ``top_atomic_latency_chains``, ``top_atomic_latency_other_lines``, ``top_atomic_latency_writes_ahead``, ``top_atomic_latency_full_aside``, ``top_atomic_latency_same_hash``, ``top_atomic_latency_four_hashes``, ``top_atomic_latency_busy_link``, ``top_atomic_latency_long_home``, ``link_large_aside_bound_writes_1``, ``link_large_aside_bound_behind_1``, ``link_small_aside_bound_writes_1``, ``link_small_aside_bound_behind_1``, ``link_large_aside_other_writes_1``, ``link_large_key_order_reads_1``, ``link_large_key_twin_writes_1``
Timeouts                              ``link_large_timeout_1``, ``link_large_mass_expiry_1``, ``top_random_lost_answers``, ``top_ctrl_timeout_change``, ``top_r5_late_write_answer``, ``link_large_aside_write_expiry_1``, ``link_large_aside_write_expiry_writes_1``, ``link_large_aside_write_expiry_other_1``, ``link_large_aside_write_expiry_other_slow_1``, ``link_large_aside_write_expiry_head_1``, ``link_large_aside_write_expiry_both_1``, ``link_small_aside_write_expiry_1``, ``link_small_aside_write_expiry_writes_1``, ``link_large_atomic_write_expiry_1``
Error and poison answers              ``top_random_link_errors``, ``top_poison_during_flush``, ``slice_fill_errors``, ``slice_poison_refetch``, ``top_spurious_completions``, ``top_poison_clean_refetch``, ``top_poison_partly_dirty_refetch``
Link reset                            ``link_large_reset_1``, ``link_large_no_reset_ack_1``, ``link_large_stale_reset_ack_1``, ``link_large_reset_edges_1``, ``top_regs_drop_count``, ``top_host_lrst_replay``, ``top_reset_stale_acks``
Host-access master                    ``top_host_``, ``top_host_read_ids_all_used``
Registers and commands                ``top_ctrl_``, ``top_regs_command_release``
Errors and interrupt                  ``top_ctrl_errors``, ``top_ctrl_interrupt``, ``top_regs_error_capture``, ``top_ctrl_error_same_cycle_large``, ``top_host_stray_reports``, ``link_large_error_order_1``
Where requests meet                   ``top_random_hot``, ``top_atomics_races``, ``top_hot_counter``, ``top_release_beside_counter_large``, ``top_replaced_frame_flush``, ``top_ctrl_queues_full``, ``top_set_pin_limit``, ``slice_mshr_full``, ``slice_retry_order``, ``slice_retry_pressure``, ``slice_retry_pressure_order_seed103``, ``slice_retry_pressure_order_seed107``, ``top_read_miss_retry_bound_seed151_large``
Reset under traffic                   ``top_random_reset``, ``top_reset_during_flush``, ``top_r6_reset_with_answers_pending``, ``top_ctrl_reset``, ``top_host_reset``, ``scope_large_reset_midway``
Limits and performance                ``top_perf_hit_latency``, ``top_perf_empty_release``, ``top_perf_release_busy``, ``top_perf_read_miss``, ``top_perf_read_miss_hard_sets_large`` and ``_2_large``, ``top_perf_host_throughput``, ``top_hot_counter_baseline``, ``top_empty_release_burst``, ``top_empty_release_after_stores``, ``top_empty_release_after_stores_sweep``, ``top_release_beside_counter_large``, ``top_atomic_latency_other_lines``, ``slice_hit_perf``
RAM wrappers, FIFOs, synchronizer     ``common_units``
====================================  ===================================================================================================================================================================================================================================================================================

Coverage
========

``make coverage`` builds every test with line, branch and cover-point counting, runs each once, and merges the counts. The target is 90% of the lines and of the branches of the design files of both builds, counted per unit and in total. The bound checkers and the behavioural models of the RAM macros are not counted. Lines are the statements of procedural blocks and branches the arms of every ``if`` and conditional operator, as the simulator counts them, so continuous assignments count in neither. A line or range of lines left out of the figures is listed in ``dv/coverage/exclusions`` with its reason, and an exclusion that holds no counted point fails the check. Note that the exclusions name line numbers, so an edit above an excluded range must move it.

The checks appear in the tally as three tests of their own (``coverage_lines``, ``coverage_branches`` and ``coverage_points``). A missed target is therefore listed in the known-failing list like a failing test. ``make ci`` runs ``make coverage`` in place of ``make test``, so one run of the tests serves both. The port's unit tests and the slice smoke tests write no counts, so they add nothing to the figures.

Cover points
============

Cover points are ``cover property`` statements in the bound checkers, and every one must be reached at least once by the whole run. A point in a checker bound to several instances counts the sum over them. The table names each point by its checker and label.

==========================  ==================================================================================  =========================================================================
checker                     cover points                                                                        case
==========================  ==================================================================================  =========================================================================
``bth_slice_io_chk``        ``c_atomic_<op>_32``, ``c_atomic_<op>_64`` for each of the ten operations           every atomic operation accepted by a slice at both widths
``bth_slice_io_chk``        ``c_far_atomic_sent``, ``c_system_load``, ``c_system_store``                        system-scope traffic leaving the slice
``bth_slice_io_chk``        ``c_fill_poison``, ``c_fill_timeout``, ``c_fill_link_error``                        a fill of each failing status
``bth_slice_io_chk``        ``c_poisoned_writeback``                                                            a poisoned dirty line written back
``bth_slice_io_chk``        ``c_request_stalled``, ``c_response_stalled``, ``c_link_request_stalled``           backpressure at each slice boundary
``bth_slice_io_chk``        ``c_response_queue_full``                                                           a slice response queue holding two responses
``bth_slice_io_chk``        ``c_range_walk_by_set``                                                             a range walk by set
``bth_slice_mshr_chk``      ``c_all_busy``                                                                      every MSHR of a slice live
``bth_slice_mshr_chk``      ``c_secondary_merge``, ``c_waiters_full``                                           a secondary miss merged into a live MSHR, and an MSHR with every waiter
``bth_slice_mshr_chk``      ``c_system_miss``                                                                   a system-scope read outstanding
``bth_slice_tag_chk``       ``c_set_at_pin_limit``                                                               a lookup in a set with all but one way pinned by fills, the limit
``bth_slice_tag_arb_chk``   ``c_scrub_forced_over_port``, ``c_urgent_scrub_over_port``                          the scrub taking its slot, or going ahead while urgent, over a port request
``bth_slice_tag_arb_chk``   ``c_port_share_over_flush``                                                         the port share granted while a flush waits
``bth_slice_tag_arb_chk``   ``c_retry_queue_full``, ``c_no_free_mshr``                                          a full retry queue, and a request with no free MSHR
``bth_slice_tag_arb_chk``   ``c_retry_yields``, ``c_retry_after_patience``, ``c_skid_full``                     a retry for an MSHR passed over by a port request, granted after its patience, and both skid entries taken
``bth_slice_atomic_chk``    ``c_atomic_issue_stalled``                                                          an atomic held at the atomic unit
``bth_slice_scan_chk``      ``c_pass_all``, ``c_flush_stalled``                                                 a pass over every context, and a flush held by the tag pipeline
``bth_link_chk``            ``c_answer_before_reset_ack``                                                       an answer arriving before the link-reset handshake ends
``bth_link_chk``            ``c_read_credits_out``, ``c_write_credits_out``, ``c_hcmp_credits_out``             credit exhaustion of each outbound class
``bth_link_chk``            ``c_poisoned_write``, ``c_poison_answer``, ``c_error_answer``                       poison and error on the link
``bth_link_issue_chk``      ``c_aside_sent``, ``c_aside_and_head_sent``, ``c_head_moved_as_aside_leaves``       the same-line rule's aside slot
``bth_link_issue_chk``      ``c_head_moved``, ``c_head_discarded``, ``c_aside_discarded``                       a blocked head moved aside, and expired requests discarded in the queue
``bth_link_track_chk``      ``c_read_trackers_all_busy``, ``c_write_trackers_all_busy``                         every tracker of a class in use
``bth_link_track_chk``      ``c_read_expired``, ``c_write_expired``                                             a tracker that expires
``bth_link_track_chk``      ``c_fetch_freed``                                                                   a write completion whose tracker the lookup of an earlier write completion of the same tag frees in its arrival cycle
``bth_link_track_chk``      ``c_read_reused_after_fetch``                                                       a read tracker taken again in the cycle after the fetch of its completion freed it
``bth_link_cmp_chk``        ``c_read_timeout``, ``c_write_timeout``, ``c_fill_and_ack_timeouts_close``          timeouts of each kind, and both in one cycle
``bth_link_cmp_chk``        ``c_timeout_starved``, ``c_credits_held_for_timeouts``                              timeout answers held for want of room
``bth_link_cmp_chk``        ``c_second_error``, ``c_answer_discarded``, ``c_late_answer_dropped``               two errors in a cycle, and answers dropped
``bth_link_cmp_chk``        ``c_fill_stalled``, ``c_fill_in_skid``                                              fills held by the crossbar, and a fill waiting behind a held one
``bth_xbar_lreq_chk``       ``c_queue_full``                                                                    a full slice-to-link queue
``bth_fifo_chk``            ``c_full``, ``c_push_refused``                                                      a full FIFO (any instance)
``bth_scope_chk``           ``c_release_joins_group``                                                           release coalescing: a release joining its context's waiting group
``bth_scope_chk``           ``c_pass_several_contexts``, ``c_release_all``                                      a pass shared by contexts, and a release of all contexts
``bth_scope_chk``           ``c_command_refused``, ``c_inv_range``, ``c_port_acquire``                          a full release queue, a range invalidation and an acquire
``bth_scope_chk``           ``c_completion_timeout``, ``c_completion_poison``, ``c_completion_link_error``      a completion of each failing status
``bth_scope_chk``           ``c_lines_saturate``                                                                a completion whose line count saturates
``bth_ctrl_chk``            ``c_command_queue_full``, ``c_completion_queue_full``                               full command and completion queues
``bth_ctrl_chk``            ``c_interrupt``, ``c_apb_slverr``, ``c_drop``                                       the interrupt, PSLVERR and a dropped command
``bth_ctrl_chk``            ``c_second_error_kept``, ``c_reports_same_cycle``                                   error capture with later and simultaneous reports
``bth_inbound_chk``         ``c_outstanding_full``, ``c_read_ids_exhausted``                                    every host transaction or read ID in use
``bth_inbound_chk``         ``c_request_parks``, ``c_wait_slots_full``                                          host reads waiting behind writes to their line
``bth_skid_chk``            ``c_park``                                                                          a host request parked in a skid register
``bth_port_chk``            ``c_wrap_read``, ``c_fixed_read``, ``c_longest_read``                               WRAP, FIXED and 256-beat bursts
``bth_port_chk``            ``c_atomic_write``, ``c_read_slverr``, ``c_read_decerr``, ``c_write_slverr``        atomics and error responses at a port
``bth_port_chk``            ``c_request_stalled``, ``c_r_stalled``                                              backpressure from the crossbar and from the GPU
``bth_port_slots_chk``      ``c_slots_exhausted``                                                               every response slot of a port in use
``bth_port_order_chk``      ``c_forward_from_a``, ``c_forward_from_b``, ``c_previous_taken_at_link``            ordering forwards between the order stages
``bth_port_order_chk``      ``c_stale_tail_other_owner``, ``c_held_head``, ``c_back_to_back_advance``           ordering list corner cases
``bth_xbar_req_chk``        ``c_ports_contend``                                                                 two ports asking for one slice in a cycle
``bth_xbar_req_chk``        ``c_load_parked_second``                                                            a load parked in the pool behind a port's head toward a slice
``bth_xbar_req_chk``        ``c_loads_parked_all``                                                              a port whose requests toward a slice fill its head, its whole pool of loads and the slice's output register
==========================  ==================================================================================  =========================================================================
