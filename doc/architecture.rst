==============================
bathurst-ccb microarchitecture
==============================

The bridge caches host lines for the GPU and keeps them coherent by release consistency. We never snoop. A release pushes out exactly the bytes its context dirtied, which we find through a dirty bitmap, and an acquire makes every clean line stale at once by bumping a generation number. Everything runs on one clock with one reset. This page explains how the units fit together. What is visible at the ports is fixed in the interface specification.

Block diagram
=============

::

   GPU AXI4 x4                                  scope-op port      APB4
       |                                              |              |
   +---v------+                                 +-----v-----+   +----v----+
   | bth_port | x4  decode, split, hash, per-ID  | bth_scope |<->| bth_ctrl|--> irq
   +---+------+     order, response buffer       +-----+-----+   +---------+
       |  port_slice_req / slice_port_rsp              |  pass, epochs, generation,
   +---v--------------------------+                    |  scrub, range walk
   | bth_xbar_req / bth_xbar_rsp  |                    |
   +---+--------------------------+                    |
       |                                               |
   +---v-------------------------------------------+  |
   | bth_slice x2                                   |<-+  counter increments,
   |  tag pipeline | data + MSHRs | scan + bitmap   |     pass done, status
   +---+-------------------------------------------+
       |  slice_link_req / link_slice_rsp          ^ write acks
   +---v--------------------------+               |
   | bth_xbar_lreq / bth_xbar_fill|  one queue per slice and link pair
   +---+--------------------------+               |
       |                                          |
   +---v------+  link_msg_t, credits   +----------+-----+
   | bth_link | x2 <------------------> | CPU socket x2  |
   +---+------+                        +----------------+
       | host requests
   +---v---------+
   | bth_inbound |--> 512-bit AXI4 master to GPU memory
   +-------------+

Units
=====

=====================  ===============================  ==============================================================================
unit                   modules                          job
=====================  ===============================  ==============================================================================
port adapter           ``bth_port*``                    AXI4 slave, AxUSER decode, bursts into line requests, slice hash, per-ID order
slice tag pipeline     ``bth_slice_tag*``               8-way lookup at one operation per cycle, pseudo-LRU, hazards, generation
data path and misses   ``bth_slice_data*``, ``_mshr*``  data and byte-dirty masks, read-modify-write, 128 MSHRs, fills
dirty bitmap and scan  ``bth_slice_scan*``              leaf bitmap, owner plane, summaries, dirty-frame counts, release scan
scope engine           ``bth_scope*``                   release queue, passes, write counters, acquire, scrub window, range walk
atomics                ``bth_slice_atomic*``            device-scope atomic ALU in the slice data path
link request layer     ``bth_link*``                    messages, credits, trackers, same-line rule, timeouts, link reset
inbound host access    ``bth_inbound*``                 host requests to one 512-bit AXI4 master
control                ``bth_ctrl*``                    APB4 registers, command and completion queues, errors, interrupt
crossbars              ``bth_xbar*``                    port to slice, slice to port, slice to link, link to slice
=====================  ===============================  ==============================================================================

Shared pieces live in ``rtl/common``: the package ``bth_pkg`` with every struct that crosses a unit boundary, the RAM wrappers, FIFOs, the round-robin arbiter, a find-first encoder and the reset synchronizer.

Addresses
=========

A line address is the byte address without its low 6 bits. In the two-slice build the slice is line bit 0 folded with bits 13, 23 and 33, so consecutive lines alternate slices and power-of-two strides still spread. The set index is the next 9 bits, and the tag keeps the rest plus line bit 0, 33 bits in both builds. Eight consecutive sets form a group, so a slice has 64 groups of 64 frames, and the dirty bitmap keeps one 64-bit row per group.

The home socket comes from the address map, by interleaving on one line-address bit (4 KiB at reset) or by a split address. Lines outside the host window are refused at the port with DECERR and never enter a slice.

Cache state
===========

A tag holds the address tag, valid, full-valid, a 4-bit generation, the owner context, the shared bit, a dirty bit and a poison bit (46 bits). The valid bytes of a line are all 64 when full-valid is set and the tag's generation equals the slice's current generation, and otherwise exactly the bytes of the line's dirty mask. This is what lets an acquire make every clean line stale in one cycle: it only bumps the generation.

A fill answered with POISON sets the tag's poison bit, and the line stays marked until it leaves the cache or is fetched again. A load or device atomic that finds a marked line current or dirty is answered SLVERR, while a system-scope load or atomic refuses only a dirty one. Once an acquire has made a clean marked line stale, the compare stage fetches it like any other stale line, and the tag write of that fetch clears the bit with the generation. So the host can repair the line, and after an acquire the next load returns the new bytes. A poisoned answer to the fetch sets the bit again. A partly dirty marked line refuses until a release has written its dirty bytes back (that write carries the poison bit), and the next acquire then makes it stale, so it is fetched as well. The slice test poison_refetch runs these cases.

Tags sit in 1R1W macros, so the pipeline can read one set and write another in the same cycle. Data and dirty masks sit in single-port macros, banked by way, so a partial write is a read-modify-write in the data path. A bank conflict never holds the compare stage. An operation that finds its bank taken moves on without its read, and the commit stage reads the bank for it, so only an operation that needs the data waits.

Each slice also keeps a leaf bitmap (a dirty bit per frame) and an owner plane (owner and shared bit per frame) in the same row layout, both 1R1W macros with a bit write mask, so an update never needs a read. For every context, a 64-bit summary in flops marks the groups where that context stored since its last pass began. Counts of dirty frames per context and of shared dirty frames let a release with nothing dirty skip the scan.

Tag pipeline
============

A lookup takes four cycles from arbitration to data: arbitrate, read tags, compare and form the data address, read data. Sources are port requests, flush operations from the scan, scrub slots, range-walk operations and retries. The scan has priority while a pass runs, and the ports keep a bounded share. Fills and waiting-list replays use the data array only, never a lookup slot, so lookups waiting for an MSHR can't block the fills that free them.

A miss, or a read whose bytes are not all valid, allocates an MSHR and writes the frame into the tag at once, full-valid and stamped with the current generation, so a miss costs one tag write. A flop CAM of the set and way of every live MSHR lets a lookup see a pending frame in the same cycle. A pending frame is never a victim and nothing invalidates it. The fill is merged under the MSHR's keep mask, which starts as the line's dirty mask and gathers every byte stored while the fetch is outstanding, so a fill never overwrites a newer store.

Retry queue
-----------

A lookup that must wait for an MSHR goes to the retry queue (``bth_slice_retry``) and replays from there. It waits either for any free MSHR or for the release of the MSHR it ran into. A port load or atomic enters the pipeline only while the queue has room for it beyond the loads and atomics already in flight, so the commit stage never waits for the queue, and the queue and the loads in flight hold at most 16 entries together. The queue keeps its entries in a RAM FIFO of 17 rows. A head that still has to wait moves to the back of the queue in a cycle when the commit stage does not push, so it never holds up a retry whose MSHR is already free, and the spare row lets it move even when all 16 entries wait. For example, in the slice test retry_order, loads whose fill returns after 100 cycles finish while retries of a line held for 3,000 cycles are still waiting ahead of them. The slice test retry_full fills the queue with waiting atomics and system-scope operations and releases their fetches from the back of the queue, and every operation must finish within 300 cycles of its release.

A waiting entry learns of its release by broadcast. Beside the FIFO, a ring of 17 small flop entries holds, for each entry, the MSHR it waits for, whether that MSHR has been released, and whether its fill failed. Every release from the fill engine is compared against the whole ring, so an entry sees the end of its own fill even when other misses take the same MSHR again before the entry reaches the head. An entry that is pushed after its MSHR was already released takes the outcome from the MSHR table, which keeps in one flop per MSHR whether the last fill failed. That is exact, because no allocation can take the MSHR between the compare stage that saw it live and the push.

A retry that waits for a free MSHR yields to port requests a few times in a row, and a retry head may take an MSHR released in the cycle it asks, as described under Read misses.

Starvation
----------

A retry that waits for a free MSHR could still wait without bound, because port loads and retries granted before it can take every MSHR that frees. We bound the wait with starvation and a reservation. Every entry that waits for a free MSHR counts the MSHR releases it sees in the queue, and after 64 of them (``RETRY_STARVE_FREES``) it is starved. Entries starve in queue order: when an entry starves, every entry ahead of it that waits for a free MSHR starves with it, because those reach the head first and would otherwise take the MSHRs kept for it. A starved entry at the head never moves to the back and never yields to a port request.

The MSHR table keeps one free MSHR for each starved entry in the queue and for each reserved retry in the read and compare stages. An operation that is not a reserved retry takes an MSHR only while more are free than are kept, counting an MSHR released in the same cycle. Every retry that the arbiter grants from the waits for a free MSHR is reserved. A starved head is granted only when an MSHR is free beyond the reserved retries in flight, and any other head that waits for an MSHR only when one is free beyond those and the starved entries. So a reserved retry always finds a free MSHR at the compare stage, and the starved entries take the kept MSHRs in queue order.

The bound, in releases, is as follows. When an entry starves, let W be the number of reserved retries in flight plus the entries ahead of it that wait for a free MSHR, which have all starved by then (W is at most 15, because the queue and the loads in flight hold at most 16). The entry needs W + 1 free MSHRs, one for each of those and its own. That need never grows, because a head granted ahead of it only moves from the queue to the reserved retries, every later entry that waits for an MSHR stands behind it, and the need falls as the reserved retries take their MSHRs. While no more MSHRs are free than are kept, no other operation can take one, so each release brings it one closer. Once W + 1 more releases have passed, enough MSHRs are free for it in every cycle until it is granted. For example, an entry that starves with two waiting entries ahead of it and one reserved retry in the compare stage is covered at the latest four releases later. An entry therefore has its MSHR kept at most 64 + 16 = 80 releases after it began to wait.

In cycles, the bound is proved only for the head. A starved head with its MSHR kept is granted within 23 cycles in which the pipeline takes an operation (the arbiter proof), and it takes the MSHR two stage advances later. Before it reaches the head, the starved entries ahead of it leave in their own turns, and that part is measured, not proved. The retry checker checks the release bound in every slice and top-level test (``a_starved_release_bound``, ``a_release_bound`` and ``a_reserved_finds_mshr``) and prints the largest figures at the end of a run. The slice tests retry_pressure_order_seed103 and retry_pressure_order_seed107 put waiting entries that have seen fewer than 64 releases ahead of an entry that starves.

Starvation costs read-miss throughput, because an MSHR kept for a retry reaches it through the arbitration and read stages, two cycles after its release, where a port load in the compare stage would have taken it at once. A retry therefore starves only after 64 releases, since starving sooner costs more of the read-miss rate.

Ordering inside the pipeline
----------------------------

A store, a fill and a flush can meet on one frame within a few cycles, and which stage reads or writes each table decides whether bytes survive. The RTL follows the rules below, which the protocol models check.

- Keep bits are set in compare, before the store's data write. A fill answers its load from the cache only for the bytes that were dirty when the fetch was issued, and merges home data under every byte that is not kept.
- A store writes its leaf bit, owner-plane entry, summary bit and byte mask in its data-write cycle, and the B follows. A flush clears the leaf bit and the mask in one cycle.
- A summary bit set in the cycle a pass starts stays set for the next release, even where that pass also takes it. The scan's row read sees the leaf bitmap as it was before a store's leaf write in the same cycle, so that store is caught by the next release.
- A load of a present line that is not full-valid and current allocates an MSHR in compare, before its byte mask is read, and is answered from the fill even if its bytes turn out to be dirty.
- A secondary read never holds compare. It joins its MSHR's waiting list or goes to the retry queue, because a read held in compare would stop the scrub, and an acquire waiting on the scrub would then wait for a fill.
- Compare uses the generation of its own cycle, so an MSHR allocated in the cycle of a bump carries the old generation and ages with it.
- A system-scope store to a pending frame sets keep bits for its bytes, as a device-scope store does.

Atomics
-------

A device-scope atomic looks up like a store. On a current, full-valid frame, or a dirty frame whose operand bytes turn out to be dirty, the commit stage reads the old line, returns it as the response, sets the dirty state and marks the summary as a store does, and hands the old 64-bit word to the atomic ALU (``bth_slice_atomic``). The next cycle, the ALU stage computes the new value and reads the frame again, and the cycle after, the write stage merges the value into that line and writes data and dirty mask. We keep the 64-bit add and compares out of the commit stage, which has little slack, and we carry only the old word through the ALU, not the line. Every lookup of the same set waits in compare while an atomic of that set is in the commit, ALU or write stage, so a load, store, atomic, flush or victim writeback behind it sees the result. Atomics to other sets flow at one lookup per cycle. The ALU stage gives way only to the fill engine's result step and to the write of the atomic ahead of it, and every other user of the bank gives way to the ALU and write stages, so a read is always followed by its write.

An atomic on a miss, a stale line or a line whose operand bytes are not valid fetches like a load, with an MSHR that has no waiter, and goes to the retry queue to wait for that MSHR's release. Its operands travel in the operation and the retry entry, so it never holds a staging slot. The replay then finds the line full-valid and current. An atomic never joins a waiting list, because the fill engine has no ALU. Its retry entry records whether the fill it waited for failed (a link error, poison or timeout), as described under Retry queue. The replay answers SLVERR exactly when that fill failed. Otherwise it looks up again, and fetches again if the line has gone in the meantime. This holds also when the atomic waited for another operation's fetch of the line. The slice test atomic_refetch runs an atomic while its MSHR is taken again by 4, 8, 12 and 16 other misses, the last of them failing, and atomics whose own fetch fails.

A system-scope atomic is one lookup. It writes back the line's dirty bytes, charged to their owner or to the shared counter like an eviction, invalidates the frame, allocates a system MSHR and then sends the far atomic. The writeback carries the atomic's op, which tells the link to watch that write. If the write is answered with anything but ACK, times out or expires unsent, the link discards the far atomic and answers it as a timeout, so the home socket never applies an atomic to a line whose dirty bytes were lost. The DATA answer returns through the fill engine as the response.

Release
=======

Passes and the snapshot
-----------------------

A release pass starts in every slice together. In its first cycle each slice loads a 64-bit pass vector, which is the snapshot of the release: the OR of the summaries of the pass's contexts and the shared-row vector. The shared-row vector marks the groups that may hold a dirty shared frame, and every pass takes it because every release writes back shared lines. A release of all contexts (``pass_all``) loads the dirty-row vector instead, the groups that may hold any dirty frame. In the same cycle the summaries of the pass's contexts are cleared, keeping only a mark that arrives in that cycle, so the live summaries start again from the stores that follow. One vector per slice is all the snapshot costs, because the scan only ever needs the OR of the summaries, where a copy of each would take another 1,024 flops in the large build.

We take the snapshot when the pass starts, not when the release is accepted. A store marks its summary in the cycle it dirties the frame, before its response leaves the slice, so every store whose response returned before acceptance is in the snapshot, even when the release waited behind another pass. Stores that land between acceptance and pass start are written back early, which the interface allows. A store during the pass marks the live summary. If its group is still ahead of the scan, the row read sees the frame and this pass writes it as well. If the scan has passed the group (a line rewritten behind the scan pointer), the frame waits for the next release of its context, whose snapshot holds the bit.

The scan then picks the next group left in the pass vector with a find-first, so a clean group costs no cycle, reads the leaf and owner rows, keeps the frames that are dirty and owned by a context of the pass or shared, and feeds one flush operation per cycle into the tag pipeline while it prefetches the next group. The operations pass through a two-entry buffer, and the scan moves on whenever the buffer had room at the start of the cycle, so the tag pipeline's ready, which is known late in the cycle, drives only the buffer. The buffer costs one cycle per pass. The flush checks the tag again, because the line may have changed since the row was read, then reads data and mask, clears the dirty state and sends one masked write. In the same cycle it sends a counter increment to the scope engine.

A frame can also take a new line after its row was read, when a store miss or a fetch takes it as a victim. Its flush must then leave it alone, because the new line was stored after the scan read the group and belongs to a later release. The tag pipeline reports every replacement to the scan one cycle after the commit stage writes the new tag, which is also the first cycle whose row read sees the new dirty state. The scan drops the frame from the rows it read before that (the row just read, the two queued rows and the row being drained). A flush operation that has already left them is marked as replaced in the flush buffer or in the tag read and compare stages, and the compare stage also marks a flush of the frame that a replacement in the commit stage is about to write. A marked flush writes nothing. The old line leaves as an eviction, charged to its owner, so the release still waits for it, but it is not one of the pass's masked writes and does not count in its lines. This costs about 15 flops per slice and no search of the rows. The slice test flush_replaced builds the case with the new line of a pass context, of another context, and in a pass of all contexts, and with a load miss that takes the victim before a store hits the new line.

The dirty-row and shared-row vectors are set by every update that dirties a frame, or dirties it shared. A read clears the shared-row bit of its group, and clears the dirty-row bit when every dirty frame of the row belongs to the pass, because the flushes of that pass leave the row with nothing the bit stands for. An update in the cycle of the read is missing from the read data, so it keeps its bit. Summary and row bits can outlive their frames (a line written back by an eviction, for example), so a pass can read a row and find nothing. Such a read costs a cycle only when no flush is waiting behind it.

The scan checker asserts the first model-checked invariant in every cycle: every dirty frame is in the leaf bitmap, its group is in the summary of its owner, and a shared frame's group is in the shared-row and dirty-row vectors. While a pass runs, a frame of one of its contexts may be missing from the live summary only in a snapshot group that the scan has not read yet, or in a read group while its flush operation is on its way.

Group order and the links
-------------------------

The order of the groups matters to the links. When the interleave bit of the address map is a group bit (line bits 4 to 9 in the two-slice build), every frame of a group has the same home, and in ascending order the groups would change socket only every few groups. At the reset interleave (line bit 6, group bit 2) both slices would then spend about 4 groups feeding one link while the other link's write channel idled. The pass vector is therefore loaded in visiting order, with the socket bit of the group as the lowest bit of the position, and the scan visits groups 0, 4, 1, 5, 2, 6, 3, 7, 8, 12 and so on, changing link at every group. Each slice and link pair has a 32-deep queue, which covers a group's writebacks while the slice feeds the other link. The socket bit is taken from the address map when the pass starts, and in split mode, on a one-link build or with the interleave outside the group bits the order is ascending. The find-first stays one 64-bit search per cycle, and the order costs a 6-way select per bit of the vector at pass start and one on the picked index.

A writeback waits at the link only for an outstanding write of a line with the same 32-bit key (see Link). Two lines share a key only when their addresses lie at least 256 GiB apart, so in practice a release never waits there. The 20-bit line hash would not do, because two lines of one group can share it (addresses that differ by k << 20 xor k for a small k), and near the end of a pass the second would leave the write channels idle for a round trip.

The order between slices at the link compares the same key. A writeback that is held for an older request of another slice stays at the head of its slice and link queue, and the queue fills behind it, so the slice stalls and only the other slice feeds both links. With a hash compare, a writeback whose line shares the hash of a hot counter would be held in this way behind each far atomic of the counter. The link test key_twin_writes builds the case with 2 to 6 far atomics aside in one slice and a write of a line with the same hash but another key in the other, which must leave within 8 cycles. Beside such a counter, with read misses running too, the weaker link's write channel is busy 74.0% of the release in top_hot_counter_large, against 73.8% in top_hot_counter_baseline_large, which runs the same traffic without the counter (``make build/top_hot_counter_large/result`` and ``make build/top_hot_counter_baseline_large/result``).

At a 144-cycle acknowledgement a link sends at most about 1,024 writes in 1,150 cycles (89%), because each write holds one of the 128 write trackers for its round trip. A release of a quarter of the frames at random lines keeps the weaker link's write channel busy as follows (``make build/top_perf_release_busy_random_large/result``, whose ``+placements=`` and ``+seed=`` arguments and ``make perf-sweep`` run more placements).

=====  ==========  ===============================================================
build  placements  weaker link busy
=====  ==========  ===============================================================
large  160         85.2% to 89.0%, median 88.4%, four placements under 86%
small  96          89.0% in each
=====  ==========  ===============================================================

In the worst placement (85.2%) each link sends a write in every cycle until its 128 trackers are taken, then waits 16 to 20 cycles for the first acknowledgement, which is the 89% above. In its last 100 or so writes only one slice is left to feed both links, because that slice holds 160 more of the lines than the other, and the links then wait up to 33 cycles. Over all 160 placements the difference between the slices' numbers of lines goes with the figure only weakly.

Counters and completion
-----------------------

Each context and the shared-line counter have two counters, one per epoch. A write carries its counter and epoch, and its acknowledgement decrements the same counter. When the pass is done in every slice, the engine flips the epochs of the pass's contexts and of the shared counter, waits a few cycles for increments already on their way, and completes the release when the old epoch's counters are zero. So a release waits for exactly the writes that could carry its bytes, including earlier writebacks and write-throughs, and never for writes issued after its pass.

Each context runs one group of releases at a time. Releases of the context queued while its group waits for a pass join the group, and a group that finds its context and the shared lines clean skips the pass and only flips and drains its counters. Groups of different contexts complete on one bus, one per cycle, and the command slots mark their releases done from it. Every group flips the shared counter, and a flip settles for 7 cycles before the next one can be made, so groups that start while the shared counter settles flip it together and are ready in the same cycle. The bus therefore takes the oldest ready group by the cycle it started, and it takes prompt groups ahead of all others. A prompt group is one that a lead release (see below) started with its context and the shared lines clean and no write of its counter or of the shared counter outstanding, which is how an empty release starts. A group loses that standing when a write it must drain reaches its own or the shared counter in its start cycle or later, which is any write of the counter until the group's flip, or a write stamped with the old epoch after it, so a prompt group never waits for writes. An empty release thus waits only for prompt groups that started before it, and never for a group of merged releases, one that ran a pass or one that waits for writes. The age is kept in one flip-flop per ordered pair of contexts (240 in the large build, 56 in the small), and the pick is one AND-OR per context over the ready groups, with no search.

For example, in the small build, empty releases of contexts 5, 4, 7, 2, 1, 3, 0 and 6 are accepted on consecutive cycles. Context 5's group flips the shared counter alone, and its release completes 13 cycles after acceptance. The other seven groups start while that flip settles, flip the counter together 8 cycles after it and are ready together. They leave in acceptance order, each 20 cycles after its acceptance.

The bound holds for the same reason with any mix. An empty release accepted in cycle A starts its group in A+1. The group is ready between A+11 and A+18, the latest when a flip of the shared counter (or of its own, by a range walk) made in A+1 must settle before its own flip, which settles in turn. The slots accept one operation per cycle over both sources, so when the prompt groups ahead of it are empty releases too, each accepted before A and ready no earlier than 11 cycles after its acceptance, the group completes by A+18. The completion then leaves 2 cycles later, or at most 5 when older device-scope operations and lead releases of other contexts wait for the port, because at most 15 operations older than it hold slots and the port posts one of them in every cycle in which one waits. The scope unit tests empty_batch, empty_shuffled, empty_among_rel_acq and empty_after_all accept empty releases of every context on consecutive cycles in rotated and shuffled orders, among REL_ACQs of other contexts, through both sources, and just after a release of all contexts that held releases of every other context, and empty_beside_late_writes readies them beside groups that started clean and then took a write of their own context before draining. The slowest took 20 cycles on both builds.

A range invalidation flips and drains every counter in the same way once its walk is done and the slices are idle, but it takes its status from the acknowledgements themselves. Every acknowledgement of any counter that reaches the engine from the cycle the walk starts until it completes counts, whether or not the walk waits for that write. An epoch's own status would not do, because a release can flip the counter first and leave the write the walk waits for in the epoch the release ended, and because an epoch keeps a failure answered long before the walk started until it reopens.

An acquire bumps the generation in every slice in the same cycle. A background scrub walks the sets and clears full-valid on every way of an old generation, so that a generation value can be reused safely. An acquire that would reuse a generation the scrub has not yet retired waits, and the scrub then takes priority over the ports, so that wait is bounded by the scrub pass. An acquire that waits for a fill of the generation it would reuse is bounded only by the link timeout. A scrub pass reports the generation that was current when it took its first set, and it reports its wrap at most 4 cycles after its last set (3 in the slice test scrub_lead), so the next pass may take its first set before the previous pass has reported.

Posting completions
-------------------

Every scope operation holds one of 16 command slots from its acceptance until its completion is posted. Each source, the scope-operation port and the command queue, posts one completion per cycle through an output register, and the single grant per cycle is what frees the slots one at a time. The grant goes to the highest rank that has a completion ready, and to the oldest within it. The first rank holds device-scope operations, INV_RANGE sent to the port, and lead releases, which are plain releases that found no release of their contexts held (from either source, and no release of all contexts) when they were accepted. The second rank holds every other release, REL_ACQ included, and the third holds acquires and range walks. A lead REL_ACQ ranks second because REL_ACQs of several contexts can finish together on one generation bump.

Rank never reorders releases of one context. A release posts only after every older release of its contexts from its own source, and after every older REL_ACQ of its contexts from either source, also through an older release of all contexts that waits for a REL_ACQ of any context. A lead release is older than every other release of its contexts, so it never waits. Its group holds no other lead release, and groups complete one per cycle, so at most one first-rank release becomes ready per cycle. An empty release is therefore never held behind the acquires that one bump completes together, as many as 15 while they wait for the scrub window, nor behind releases of another context that were merged into one pass. A device-scope operation waits only for older operations of the first rank, at most 15, so it leaves within 17 cycles of acceptance while the port takes completions. The scope unit test acquire_burst puts an empty release and a device-scope operation beside a burst of 13 acquires, and they take 13 and 2 cycles. Acquires and range walks, which have no bound, can wait as long as the port has a release or a device-scope completion ready in every cycle.

Link
====

Each link has 128 read and 128 write trackers with tag-only tables in 1R1W macros and free bitmaps in flops. Requests from a slice reach the link through one in-order queue per slice and link pair, and the same-line check runs at the head of each queue against a 32-bit key of the line per write tracker, which is the 20-bit line hash with line bits 31 to 20 above it. Lines that share a key share the hash, so the aside queue, which works on the hash, keeps every request behind an older one of its key. Lines whose addresses differ only in bits 31 to 0 (256 GiB of host memory) never share a key, so a request waits for a write of another line only when the two lie at least that far apart. The keys fill 4,096 flops per link, which is the most an array may keep in flops. The key compare is 12 bits wider than a hash compare, and the 12 bits need no XOR on the head. A head that must wait stands aside, as described below, so that other lines can pass. A request that passes the check goes onto the rd or wr channel in that same cycle, with its tracker and credit, and there is no send register. A read that finds its channel free therefore leaves on the wire in the cycle after its push. The channels are driven through the head check and the round-robin grant from flops only, and the path has the whole cycle less the port's output budget.

Requests that wait
------------------

A hot line (a counter that every port increments with system-scope atomics, or a line written back again while its first writeback is outstanding) gives a chain of requests that each wait a round trip for the one before. We keep such chains out of the way of other lines with an aside queue per slice and link pair (``bth_link_aside``). Every request that fails the head check, and every later request of the same line hash while that hash has requests aside, moves from the head into the aside queue, and the head goes on with the next request. The aside queue is in order. Only its front entry (the aside head) is checked against the write trackers, and it is sent or discarded like a head. Requests of up to four line hashes share it. A blocked head of a new hash joins them only while every hash aside has a single request, so a blocked request never queues behind a chain of another line, and a chain never holds up a request of a line with nothing outstanding while the queue has room.

=================  =======================================================================================================  ============================
part               contents                                                                                                 cost per slice and link pair
=================  =======================================================================================================  ============================
aside rows         32 rows of request (654 bits), stamp (6) and line slot (2), a ``bth_ram_queue`` in register-file macros  15 ``fakeregfile_32x46``
aside head         the queue's head register (662), with the age (5) and first-cycle flag of a slice queue head             668 flip-flops
queue control      pointers and counts of ``bth_ram_queue``                                                                 27 flip-flops
line table         4 slots of 20-bit hash and 6-bit count (a slot is live while its count is not zero)                      104 flip-flops
far-atomic fences  one at the slice head, one at the aside head and one per line slot (valid, failed, write tracker)        54 flip-flops
aside check        the aside head's key against the 128 write tracker keys, in compare rows of the tracker unit             logic only
=================  =======================================================================================================  ============================

A pair's 15 macros measure 6.08 x 16.80 um each (1,532 um2 in all, or 3,145 um2 with the placement halo). The large build has four pairs and 60 such macros, the small build one pair and 15. The counts above are from the widths. The rows fill 15 macro columns (690 bits) whatever their width between 645 and 690 bits, and 32 is the smallest macro depth, so a shallower queue would cost the same.

A head that must wait joins the slot of its hash if the line table has one, and otherwise takes a free slot. It stays at the head when the aside queue is full, when all four slots hold other hashes, or when it would take a new slot while another slot counts two or more entries, and then holds the queue behind it. The last rule keeps short chains from queuing behind long ones. For example, with far atomics L2a2, L1a2 and L2a3 aside (the second and third of line L2 and the second of L1), the second atomic of L3 would leave only after L2a3, two round trips away, although its own line frees after one. It waits at the head instead and is sent from there when its line frees, and the third atomic of L3 then finds single entries aside and stands aside. A request that waits at the head this way holds the requests behind it until its own line frees or the chain ahead drains to one entry, whichever comes first. A slot counts its entries. The count goes up when a request stands aside and down when the aside head leaves, by the slot number stored in the row, and the slot frees at zero. The table and the count are read from flops, so a slot that frees can be taken from the next cycle. A head whose hash has a slot stands aside even when no tracker holds it back and even when it has expired, because an older request of its line is still aside. Such an expired head is discarded in its turn from the aside head. Requests stand aside in queue order, so their stamps rise from the aside head back, and the aside head is the oldest unsent request of its slice and link. It goes first within its slice, both to the channels and to the discard slots, and the discard order by stamp is kept.

The aside head is compared with every write tracker's key in each cycle, so it waits for the writes its own predecessors sent from the aside queue as well as for those it found on entry. The tracker unit is built with one compare row per slice head and one per aside head, so each pair has a second row of 128 tracker compares. The aside head is sent in the cycle after the answer that frees its last matching tracker.

Two slices share no line, so a write of one slice holds a request of the other at the trackers only when their lines share a key. The link keeps the requests of one key in age order between the slices, so a write or far atomic of one slice stays off the wr channel while another slice has an older request of the same key at its aside head or slice head, unexpired. A request held this way stays at its head and does not stand aside, which is why the order takes the key and not the hash (see Release). The answer bound of the interface specification holds with this rule, and the link test aside_other_writes checks it with 2 to 9 younger writes of the same key from the other slice, none of which may be sent first. The link test key_order_reads holds a read of a key at the slice head or aside head of one slice for want of a read credit and checks that a younger write or far atomic of that key in the other slice, at its slice head or aside head, waits for it. The age comes from the stamps. A stamp counts ticks of T/16, which is 512 cycles at the default T, so many requests share one. Equal stamps are therefore ordered by which request reached its slice head or aside head first, and by slice within one cycle. A flop per ordered pair of heads of different slices holds that order, eight on the large build, and a flop per aside head marks it as seen before. The order is total, so two requests never wait for each other. Among requests of one tick, a request that reached its head later can still be passed by those already waiting at the other slice's two heads, at most two per step of its own aside queue. Reads are not held, because a read on the wire holds nothing back. The compares take only the keys and stamps of the heads and the pair flops, all from flops and queue outputs, and they feed the channel request beside the tracker match. The issue checker asserts the rule for strictly older stamps (``a_write_key_order``).

The far-atomic fence follows the position of the atomic. A system-scope atomic's writeback and its far atomic are pushed back to back into their slice's queue and are of one line, so when the write leaves (sent or discarded) the atomic is the next request to leave the place the write left from. We keep three kinds of fence, each holding the write's tracker and whether the write failed.

* A write that leaves the slice head sets the head fence. The next request to leave the slice head is its atomic. If the atomic stands aside, it claims a new slot (its line had nothing aside when the write was sent) and the fence moves into that slot's fence.
* A write that leaves the aside head sets the aside fence when its atomic is aside behind it or stands aside in that same cycle (its slot then counts more than the write), and the head fence otherwise. Marked writes of two lines can leave the aside head and the slice head in one cycle, one sent and the other discarded. The aside write's atomic is then aside behind it, and each fence takes the status of its own write.
* A slot fence applies to the atomic that claimed the slot, which is the slot's first entry.

Each fence watches its tracker. An ACK ends it, and any other answer or a timeout marks it failed, as does a write discarded unsent. A far atomic with a failed fence is discarded instead of sent, and the request that a fence applies to ends it whichever way it leaves. So a fence never outlives its atomic, a later atomic of the line cannot take it over, and a reused tracker cannot mark it.

The pipeline keeps every macro read behind a register. The head check reads only flops (the head register, the tracker keys and the line table). A head that stands aside is written into the aside rows in the cycle of its check, with the write data from the head register and the enable from the check, which does not depend on the channel grant. A request that stands aside into an empty queue goes to the aside head register and is checked in the next cycle. One behind others waits in the rows, whose output holds the oldest stored row and is loaded into the aside head register in the cycle the aside head leaves, so the aside head sends or discards one request per cycle. A row written in the cycle before the aside head leaves is not yet on the RAM output, because the RAM returns old contents for a row read and written in one cycle. ``bth_ram_queue`` counts such a row as stored only from the next cycle, so the aside head stays empty for one cycle and then loads it. The aside pop reaches the RAM's read address through the head check and the channel grant, where it only selects between two addresses, the same path as the slice queue's pop.

The aside rows hold only requests the slice has already pushed, so the intake limit counts pushes into the slice queues, and a request aside keeps the stamp of its push. Credits and trackers are taken when a request is sent, from the head or the aside head alike, and a request aside holds neither. Reset empties the aside queue, the line table and the fences. Until the link runs no write tracker is live, so nothing stands aside before the handshake ends, and the rows are never read before they are written.

Host requests
-------------

Host requests wait in a 32-entry buffer per link. The inbound unit takes a request from a link only while its skid register for that kind is empty, and the request goes on to the AW/W stage or the read intake in the same cycle if that stage is free or leaving, or waits in the skid. So the ready toward the link comes from flops, and no AXI ready or answer of the host-access master reaches the link's buffer, while a master that never stalls still takes one read and one write per cycle (``make build/top_perf_host_throughput_large/result`` measures 1.0 of each). A read that waited in its skid is compared with the write ring only when it reaches the intake, so it may also wait for a write that arrived after it, which the interface specification allows. The skids cost 670 flip-flops, and the unit has 3,591 (``make pnr-synth PNR_UNIT=bth_inbound PNR_BUILD=small``).

Timeouts
--------

Every request is aged from its push into its slice-to-link queue, so a request stuck behind a lost answer, or queued behind write trackers held by late answers, still times out. Ages count ticks of a sixteenth of T. The link keeps a 6-bit tick count, each queue entry stores the count from its push, and the link takes a new head's age from the difference and holds it in a register from then on. The difference cannot wrap through its 64 ticks in practice, because an entry is younger than the head in front of it, and an expired head leaves through its discard slot within a few cycles. A far atomic behind a writeback that waited far past T in its queue is therefore discarded with its writeback, as the interface specification requires.

Expired requests leave on two paths per link: fills (reads and far atomics) and write answers, one of each per cycle. Each path answers its requests in the order they entered, to within one tick. An expired tracker keeps counting ticks up to an age of 21, and its timeout engine takes the oldest age present, in any order within that age, by a first-one search over the trackers of that age. The discard slot of each class takes the oldest unsent expired request of either slice by stamp, and a slice whose expired write stands aside while an expired read waits at its slice head gives its one departure of the cycle to the write, which entered first. An engine's answer reaches its path one cycle after the engine goes, so an unsent request can find the path taken. When that request is at least as old as the engine's age group, the engine sits out the cycle and the request takes the path in the next. When both engines want the fill path, the older group goes first, and equal groups take turns. A completion that reads its tracker's row holds that class's engine for the cycle, and a late answer to a tracker already answered holds nothing.

The crossbar limits how fast each class enters a link's queues, because with two slices requests can enter at two per cycle while a path answers one. It lets the requests of each class in at most T/8 - 4 ahead of one per cycle. A far atomic counts in both classes, because it times out on a write tracker, whose engine serves both paths one answer per cycle, and is answered with a fill. In age order, a request that has expired then waits only for requests of its class that entered no later than one tick after it, and a path answers one request per cycle while any waits. An answer therefore leaves at most T + T/16 + 2 cycles for the expiry, T/16 for the tick and T/8 - 4 for the intake after the request's entry, plus a few cycles of pipeline, which is inside 1.25 T + 16. Two things can add a cycle here and there. A write completion under lookup makes an engine give way even when it answers a far atomic and leaves the write path free, and trackers older than 21 ticks share one group. At the default timeout the intake limit is far above anything the trackers and queues can hold, and it never binds. At T = 64 it is 4 requests.

The link checker asserts the bound for every timeout answer, taking each request to have entered in the last cycle of its tick. The link tests one_link_expiry and one_link_expiry_mixed feed one link from both slices at T = 64. The link test atomic_write_expiry sends 16 to 48 far atomics from one slice and as many writes from the other, one of each per cycle at T = 64, and aside_write_expiry_other, _head, _both and _other_slow put unsent writes beside 40 or 120 younger timeouts of the other slice.

Read misses
===========

Port side
---------

A port keeps every line it has issued in a response slot until the line's response has left on R or B, so a port has as many lines outstanding as its 128-slot buffer holds, whatever IDs they carry. The slots of one ID form a list in issue order, linked through a RAM, and a RAM indexed by ID holds the last slot issued per ID. A new slot is linked behind that slot two cycles after issue, once the owner of the slot has been read back and the slot is still a live tail. Otherwise the new slot starts a list of its own. Only list heads may be taken by the R engine and the B walker. The same table serves reads and writes. After reset each table writes its 256-row tail RAM empty, one row per cycle, and the port holds its AR, AW and W readies low until both walks are done, so no tail row is read before its first write. The walk ends inside the slices' 512-cycle tag clear.

A head that is answered is offered in one of two ways. The order table picks one answered head round robin over the 128 slots and holds it in a register, so the search never sits on the take path, and a hit is never held behind another ID's miss. The pick stays valid until it is taken, because an answered head leaves the heads only when it is taken. The walker also gets the successor of the slot it took one cycle earlier, read from the link RAM, and may take it in that very cycle if it is answered. Lines of one ID thus leave on consecutive cycles (the port unit test's back-to-back rounds measure it). A successor that is not taken at once waits in a register, which keeps a two-beat line followed by the next one of its ID. The pick goes first, so the successor, which arrives late in the cycle, never decides whether the pick is taken. A waiting successor that the pick passes over, or that a newer successor follows, moves to the heads, where the pick finds it in turn. The successor is never a head, and its live-tail flag is cleared one cycle after its take, which keeps the late take off the 128 flags. A slot linked behind it in the cycle of the take becomes a head instead. A head whose answer arrives while the R path is idle bypasses the buffer, which keeps the hit at 8 cycles. On the write side, a line taken in the cycle its predecessor retires reads its worst-response carry before that predecessor writes it, so the carry is forwarded.

The AR and AW queues of a port decode each burst and check its page against the host window as the burst enters. The AR queue goes one step further and keeps in each entry the line visit that the entry presents next, with its byte mask, its slice and the R record. The first visit is worked out as the burst enters and each later one from the head in the cycle the head's line leaves, so a read line request leaves the port from flops, one line per cycle, and the hit still takes its one cycle of port decode and hash. The AW side hashes its gathered line into the line buffer. The window may change only while no GPU request is outstanding, which makes the early check safe.

Miss path
---------

Beyond the ports, the read-miss rate is set by MSHR life. 128 MSHRs per slice at 80% of a line per cycle per link leave at most 160 cycles per miss. Each slice serves both links, so a link gets only its share of the misses (link 0 took 2,984 of the 6,000 misses of address set 1 in the run below), and 80% on that link needs about 161% of a line per cycle in total, which is 0.80 allocations per cycle in each slice. The home agent takes 144 of those cycles, so the path below keeps the bridge's own cycles few and lets no busy unit hold up traffic for another.

Request crossbar. Every port has a head register toward each slice and one pool of loads that its heads share, and a line for a busy slice waits there while the port goes on with the other slice. A head holds one request of any kind. The pool holds 22 loads per slice (44 per port on the large build, 22 on the small one), and the loads of one slice may fill it. A load carries no data or atomic fields, and the port forms every load's byte mask as one run of bytes, so a pool entry keeps only the load's scope, context, line address, requester and the first and last byte of its mask, with the slice and home link of its line (71 bits). The full request is rebuilt when the load moves to its head. The pool's rows stay in age order and close up when loads leave, at most one per slice per cycle. A port is taken when its head toward the addressed slice is free, or for a load when its pool has room, and both come from flops, so slice ready never reaches port ready. A store or atomic needs a free head, which means that no load of its port waits for that slice. A request into a free head can still win the slice's arbitration in the cycle it arrives, which keeps the hit at 8 cycles. Queues reorder lines of one port to different slices and links, and this is allowed because lines of one address always meet in one slice and one link and the port's response slots restore ID order. The pool stays in flops because its rows are written and closed up in the same cycle.

When a head leaves, the oldest load of the pool for that slice normally moves up. Each slice also counts the loads it took per home link over the last 64 cycles. If it took fewer for one link and the pool holds a load of that link for the slice, the oldest such load moves up instead, but at most twice in a row past an older load of the slice, after which the oldest goes. A port's oldest request toward a slice is thus passed at most twice in a row, and the crossbar's checker asserts this. Loads of one line share slice and link while the address map stays, so they keep their order.

Under random misses the two rules do different work. The rate of the weaker link is its share of the allocations times the allocation rate of both slices. The pool lets a slice whose MSHRs are all busy keep its loads waiting in the crossbar while the other slice is still fed, and the link balance gives each link about half of every slice's allocations while the pool holds loads of both links, even when the address set sends fewer lines to one of them. Without the balance a link gets exactly its share of the lines, which in the worst of the 240 sets below is 48.5%. In that set (110) one slice also gets 52% of the lines, so that slice's MSHRs bound the rate of the whole bridge, and the other slice runs with a few MSHRs idle whatever the crossbar holds.

The heads cost 5,176 flip-flops in the large build (eight of 647 bits) and 1,294 in the small one, and the pools 12,496 and 3,124 (44 and 22 entries of 71 bits per port). The link balance of a slice keeps 144 flip-flops, most of them the two bits per cycle of its 64-cycle window. Synthesis of the unit alone gives 19,530 flip-flops on the large build (``make pnr-synth PNR_UNIT=bth_xbar_req``) and 5,124 on the small one (the same with ``PNR_BUILD=small``). The layout of the large build's unit takes 17,234 um2, most of it in the pools' rows and the network that closes them up, and meets the clock with 42.58 ps to spare (README, Sign-off). The request crossbar alone therefore has more than three times the 6,000 flip-flops that the budget gives the crossbars, and the four crossbars have 26,510 in the whole large build, which has 86,211 flip-flops of its 90,000 (``make synth-large``).

Slice. The arbitration stage has two skid entries (about 270 flip-flops per slice), so the crossbar can hand over the next request while a retry or a bank wait holds the first. A retry that waits for a free MSHR yields to a port request, which takes the freed MSHR just as well if it misses. After three yields in a row (``RETRY_PATIENCE``) the retry goes first, so port hits cannot hold it back for long, and a starved retry never yields (see Tag pipeline). Retries for a release and the other retries keep their round-robin turn. A retry head that waits for a free MSHR asks for the pipeline also when an MSHR frees in the same cycle, and that MSHR is then reserved for it. The compare stage may allocate the MSHR that the fill engine releases in that cycle. The table applies the allocation after the release and the filled mark of the cycle, because the fill's last data write is ordered by that cycle's bank grant and the new owner writes the MSHR's payload only in its commit step. An entry that waits for that release was pushed from the compare stage's view of the cycle before, so it still hears the release. The compare stage never waits for its data bank (see Cache state), because under random read misses nearly every lookup misses onto a clean victim and needs no data. On a bank that both want, the compare stage and the fill engine take turns. A compare stage that loses its turn moves on and leaves the read to the commit stage, whose read gives way to the fill engine.

The commit stage pushes a link request into the slice-to-link queue in the cycle of its step and waits for the queue's room, because the queue already registers its input in its head register or its RAM. The counter increment leaves in the same cycle, so no write reaches the queue ahead of its increment. The requests keep the commit stage's order, so a dirty victim's writeback enters the queue one step ahead of its frame's fetch, a far atomic follows the write of its line, and the keep mask is written in the step that issues the fetch.

Link. A read is checked and sent in the cycle its queue head comes up (see Link). The link reads the tracker table in a completion's arrival cycle and answers it in the next. The tag on the wire selects the tracker's free and answered flags, and a completion to a live tracker that has not been answered reads its table row at once. This fetch frees a read tracker in the arrival cycle, so a new read can take it from the next cycle while the lookup still answers from the fetched row and flags. In the probes run below a read tracker is held for 144 cycles, so at the home agent's 144 cycles it turns over every 145. A write tracker is freed by the lookup in the next cycle, because its line key serves the same-line check until then and the lookup tells the far-atomic fences whether the write failed. A late answer to a tracker that the timeout engine has answered reads nothing and is dropped, and it frees the tracker as an answer in time would (a read tracker at its fetch, a write tracker at its lookup). A data completion that finds no completion-buffer row is dropped before its fetch, so it never frees a tracker. The engine of the completion's class gives up the table in the arrival cycle, and an engine whose pick in the next cycle is the tracker under lookup waits a cycle, because the lookup answers that tracker. The pick is compared with the tag rather than masked out of the engine's search, which keeps the decoded tag's fan-out off the search and off the path of failed writes to the request side. Between the two cycles only the lookup of an earlier completion with the same write tag can change a write tracker, by freeing it, and the second completion is then taken as one to a free tracker. A second completion of a read tag finds the tracker already freed by the first one's fetch (link_large_repeat_answers_1 sends such repeats). On its way to the table's read address the tag passes only the select of the two flags and a few gates.

The link also writes a completion's data into a register as it arrives. A fill of a read tracker whose answer finds the fill queue, the timeout-answer queue, the skid and the output stage empty is offered to the fill crossbar in its answer cycle, with its data from that register. Only a fill that the crossbar does not take goes into the output stage, whose buffer row is read in the same cycle, so the crossbar sees the same fill again in the next cycle. The offer is decided from flops (the lookup's flags and the class bit of the tag), and the slice and MSHR fields come from the read table's output. A far atomic's kind comes from the write table, so its fills go through the output stage. A skid register sits behind the output stage, and a fill from the queues or the output stage is taken whenever the skid was empty at the start of the cycle. The crossbar's ready, which arrives late from the slices, only moves the stage and the skid, picks the buffer row to read and frees the row of a fill that leaves, and the credit of that fill is counted in the next cycle, so the fill queue's rows, counts and pointers never see it. A fill taken at once frees its buffer row in that cycle. The data register costs 512 flip-flops per link. Synthesis of the link alone gives 9,306 flip-flops, over the budget of 7,000 for a link and within the 90,000 of the whole build, and its layout estimate meets the clock with 2 ps to spare, on a path from ``xbar_link_lreq`` to ``bth_link_wr_msg`` (``make pnr-synth PNR_UNIT=bth_link``).

Fill and response crossbars. The fill crossbar hands a fill straight to a slice whose output register is empty and which is ready, so a fill waits in the register only when its slice did not take it. The slice's ready only enables the register and its valid flop, and that flop selects what the slice sees, so ready never reaches the fill's path into the slice. A link whose fill loses its slice to the other link parks it in a register of its own and goes on with its next fill, and a parked fill goes before new fills to its slice. The response crossbar has an output register and a park register per slice. A response that its port does not take moves to the park, so the slice can hand over its next response to another port, and a parked response goes before newer ones to its port. Without the parks a fill that lost its slice would hold its link's completion buffer, whose completions hold their credits, and a response that lost its port would hold the slice's fill engine, which takes one fill at a time.

Measured figures
----------------

The figures below come from probes that print occupancy and life per 1,000 cycles and the step timeline, built in with ``make build/probes/top_perf_read_miss_large/result PORT_PROBES=1 BUILD_DIR=build/probes``, over address sets 1 to 4 of the large build with a new ID per load. An MSHR lives from the cycle after its allocation to the cycle after its release. Because an MSHR can be busy across two owners without a free cycle, the probes give its mean life as the occupancy over the allocations.

The table gives the cycles from the step before, for the first miss of the run, when the bridge is still nearly empty, and as the average over all 24,000 misses of the run under full load. The quiet miss holds its MSHR for 148 cycles, 144 of them in the home agent and 4 our own: the commit step's push, the link's take of the queue head, the fill leaving the link and the MSHR release. Under load an MSHR lives 151.4 and 151.5 cycles in the two slices (occupancy over allocations in the windows of the second table), which is over the 150 cycles of the budget (Budgets). Under load a load waits longest in the request crossbar, before its MSHR is allocated, because the MSHRs of its slice are busy and the pool holds up to 44 loads per port.

================================================  =====  ==========
step                                              quiet  under load
================================================  =====  ==========
port to crossbar (after the AR handshake)         1      3.59
crossbar to slice                                 1      106.34
arbitration grant (last)                          0      5.26
MSHR allocation (tag read, compare)               2      2.01
push into the slice-to-link queue                 1      1.00
link takes the queue head                         1      3.22
read sent                                         0      0.00
answer received (home agent)                      144    144.00
fill leaves the link                              1      1.56
fill taken by the slice                           0      0.92
MSHR release                                      1      1.06
================================================  =====  ==========

In the 11 windows of 1,000 cycles in which a slice had 122 or more of its MSHRs busy, the probes show the following, per slice or per link and cycle.

=================================================  ===============
figure                                             under load
=================================================  ===============
MSHRs busy, of 128 (window averages)               127
MSHR allocations per cycle                         0.84 to 0.85
port loads granted per cycle                       0.83 to 0.85
retries granted per cycle                          0.15 to 0.17
cycles in which the arbitration stage stalled      at most 0.012
reads sent per cycle on each link                  0.80 to 0.86
cycles a read waits for a credit                   0
cycles a read waits for a tracker                  at most 0.045
read trackers busy, of 128 (window averages)       117 to 124
=================================================  ===============

Most of the bridge's own cycles under load are queueing. Both slices share each link's read channel, which sends one read per cycle, so a read waits a few cycles from its push for the channel. Each slice takes one fill per cycle and gets about 0.8 per cycle from the two links, so a fill waits about a cycle for its slice wherever it is held. In address set 1 a released MSHR waited 0.8 cycles on average for its next allocation. The retry checker of the same run counted 33 starved retries in each slice.

The weaker link's rate depends on the address set. A set that sends more of its lines to one slice is bound by that slice's MSHRs, and a set that sends fewer of its lines to one link leaves the link balance less to choose from once the pools hold mostly loads of the other link. Set 110 does both (52% of its lines in one slice, 48.5% in one link) and is the worst of the 240 sets measured, at 81.21%. The large build meets the target on every set, with a median of 83.4%. Because the rate follows MSHR life, one more cycle of it costs about half a point.

=====  ==============  ============================================================  ====================================================================================
build  address sets    weaker link                                                   measured by
=====  ==============  ============================================================  ====================================================================================
large  1 to 240        81.21% (set 110) to 84.26%, median 83.4%, none under 80%      ``make perf-sweep PERF_SWEEP_NAMES="read_miss_large read_miss" PERF_SWEEP_SETS=240``
small  1 to 240        85.41% to 85.90%, none under 80%                              ``make perf-sweep PERF_SWEEP_NAMES="read_miss_large read_miss" PERF_SWEEP_SETS=240``
large  1 to 4          83.03% on the worst set (set 3)                               the probes build above
=====  ==============  ============================================================  ====================================================================================

Budgets
=======

===================================================  ==================================================================================================================================================================================
target                                               budget
===================================================  ==================================================================================================================================================================================
hit, AR handshake to first R beat (8 cycles)         port decode and hash 1, crossbar 1 (the slice's arbitration register), tag read 1, compare 1, data read 1, slice to crossbar 1, port R register 1, spare 1
empty release (24 cycles)                            acceptance 1, clean check 2, epoch flip 1, settle 6, zero test 1, completion 2
release write channel busy (85%)                     write tracker life of at most 150 cycles at a 144-cycle acknowledgement, so at most 3 cycles from an acknowledgement to the next write, and 32-deep queues per slice and link pair
random read misses (80% of 64 B per cycle per link)  MSHR life of at most 150 cycles under load, so about 4 cycles of the bridge's own per miss, and read-tracker life of at most 160 cycles
flip-flops, large build (90,000)                     ports 3,000 each, slices 11,000 each, links 7,000 each, crossbars 6,000, scope engine 3,000, inbound 4,000, control 3,500
flip-flops, small build (45,000)                     the same units at their small counts
===================================================  ==================================================================================================================================================================================

Every array over 4,096 bits goes through a RAM wrapper to an ASAP7 macro. The mapping is listed in the RAM mapping note.

Port timing
===========

The units are laid out one by one, so every signal between two units, and every port of the top, gets one settle time after the clock edge, as a share of the period. The sender's output must settle by then and the receiver has the rest of the period, so the two layouts of a path between units add up to exactly one period. Most signals settle at half a period. The paths below run through a unit from an input to an output in the same cycle, and their signals settle earlier or later, so that each unit on the path gets its share (``syn/constraints.sdc`` holds all of them). The shares came from the port paths of each unit's synthesized netlist at the slow corner, with about 40 ps left on each side of a boundary.

=============  ===============================================================================  ===============================================================================  ============================  ==============
unit           inputs                                                                           outputs                                                                          inputs settle                 outputs settle
=============  ===============================================================================  ===============================================================================  ============================  ==============
bth_ctrl       ``apb_bth_penable``, ``init_done``, ``link_ctrl_drop_count``, ``link_ctrl_up``   ``bth_apb_prdata``, ``bth_apb_pslverr``                                          0.5, 0.35, 0.5, 0.5           0.65
bth_ctrl       ``apb_bth_psel``, ``apb_bth_pwrite``, ``apb_bth_paddr``                          ``bth_apb_prdata``, ``bth_apb_pslverr``                                          two cycles (APB setup phase)
bth_port       ``init_done``, ``xbar_port_req_ready``                                           ``bth_gpu_arready``, ``bth_gpu_awready``, ``bth_gpu_wready``                     0.35, 0.4                     0.5
bth_xbar_req   ``port_xbar_req``, ``port_xbar_req_valid``, ``port_xbar_req_slice``              ``xbar_port_req_ready``                                                          0.3                           0.4
bth_xbar_rsp   ``slice_xbar_rsp_valid``                                                         ``xbar_slice_rsp_ready``                                                         0.3                           0.4
bth_xbar_rsp   ``port_xbar_rsp_ready``                                                          ``xbar_slice_rsp_ready``                                                         none (tied high by the port)
bth_xbar_fill  ``link_xbar_fill``, ``link_xbar_fill_valid``                                     ``xbar_slice_fill``, ``xbar_slice_fill_valid``                                   0.35                          0.6
bth_xbar_fill  ``link_xbar_fill``, ``link_xbar_fill_valid``, ``slice_xbar_fill_ready``          ``xbar_link_fill_ready``                                                         0.35, 0.35, 0.6               0.72
bth_xbar_lreq  none (from flops)                                                                ``xbar_slice_lreq_room``                                                                                       0.2
bth_inbound    ``link_inb_hreq``, ``link_inb_hreq_valid``                                       ``inb_link_hreq_ready``                                                          0.3                           0.5
bth_inbound    ``link_inb_hcmp_ready``                                                          ``bth_gmem_rready``, ``bth_gmem_bready``                                         0.25                          0.5
bth_scope      ``sop_bth_valid``, ``sop_bth_op``, ``ctrl_scope_cmd``, ``ctrl_scope_cmd_valid``  ``bth_sop_ready``, ``scope_ctrl_cmd_ready``                                      0.4, 0.4, 0.3, 0.3            0.5, 0.55
bth_scope      ``cfg``                                                                          ``scope_slice_ctl``                                                              0.12                          0.2
bth_slice      ``xbar_slice_lreq_room``                                                         ``slice_xbar_fill_ready``, ``slice_xbar_lreq_valid``, ``slice_scope_inc_valid``  0.2                           0.6
bth_slice      ``xbar_slice_rsp_ready``                                                         none (pops of the response queues)                                               0.4
bth_slice      ``scope_slice_inv``                                                              ``slice_scope_inv_ready``                                                        0.25                          0.45
bth_slice      ``scope_slice_ctl``                                                              ``slice_scope_inc``, ``slice_xbar_lreq``                                         0.2                           0.5
bth_link       ``xbar_link_lreq``, ``xbar_link_lreq_stamp``, ``xbar_link_lreq_valid``           ``bth_link_rd_*``, ``bth_link_wr_*``, ``link_xbar_lreq_ready``                   0.15, 0.15, 0.2               0.55
bth_link       ``inb_link_hcmp``, ``inb_link_hcmp_valid``                                       ``bth_link_hcmp_msg``, ``bth_link_hcmp_valid``                                   0.35                          0.5
=============  ===============================================================================  ===============================================================================  ============================  ==============

Two handshakes of the slice are cut so that no ready from a neighbour reaches its registers or bank macros in the same cycle. Toward the links, the slice-to-link crossbar gives each slice room bits (``lreq_room_t`` in ``bth_pkg``) instead of a ready. For every link they tell whether the slice's queue to that link has room and whether the link's intake of fills and of write answers is open. The queue's bit is its ready, which is its active flag and the top bit of its count, and the intake flags are flops of their own, loaded with the open state of the next count. The commit stage takes the bits of its request's home link and answer classes and steps only when they are set, and the crossbar takes every request it is sent. The crossbar's checker asserts that every request finds room in its routed queue and intake (``a_request_taken``), and the slice's checker that it was sent with its room bits set.

Toward the ports, each of the slice's two response lanes (the commit stage and the fill engine) pushes into a two-entry response queue (``bth_fifo``), and it pushes only while the queue has room, which comes from the queue's count. The response crossbar's ready then only pops the queues. A response pushed into an empty queue is shown in the next cycle, so the hit stays at 8 cycles. A lane whose response waits at the crossbar can push one more before it stalls. The queues cost about 1,050 flip-flops per slice, of the 11,246 that ``make pnr-synth PNR_UNIT=bth_slice`` gives.

The longest chain between units runs from the slice's fill acceptance (0.6) to the fill crossbar's ready to the link (0.72), which the link's completion stage takes. By the synthesis estimate, the slice meets the clock with 13 ps to spare, on its path from the commit stage's command register (``u_pipe.s3_cmd_q``) to ``slice_xbar_fill_ready``, and the slice-to-link crossbar with 44 ps (``make pnr-synth PNR_UNIT=bth_slice`` and ``PNR_UNIT=bth_xbar_lreq``). The slice's layout, 175,834 cells, meets setup against the budgets with only 0.85 ps to spare at the slow corner, on a path from ``xbar_slice_req`` into a data bank macro, and hold with 26.17 ps at the slow corner and 19.42 ps at the fast one (``make pnr PNR_UNIT=bth_slice``). ``make port-budgets`` checks that every boundary between two units adds up to a period.

Reset reaches the outputs through the clears in the cycle in which ``rst_n`` falls. The paths from ``rst_n`` to the valids and readies at the top's ports are timed, those to registers and to other units are not, because the flops that take them are held in clear by then. The link's valids and the scope-operation ready are ANDed with ``rst_n``, because their logic from the cleared flops is too deep to settle in that cycle. ``make reset-paths`` lists which of these outputs the constraints time.
