========================
Protocol model checking
========================

The release, acquire, scan and generation protocol and the link's ordering and replay rules are checked with rumur on two Murphi models in ``dv/model``. The messages model, ``bth_protocol.m``, follows every message between the slices, the scope engine, the links and the two sockets. The pipeline model, ``bth_pipeline.m``, follows one slice's tag pipeline cycle by cycle, because the pipeline reads the protocol's state in one stage and writes it in another. Both run at the smallest size at which requests collide: two contexts, two lines, two sockets, and two bytes per line so that a line can be partly dirty.

``make model`` generates each checker, compiles it with ``gcc -O2 -mcx16`` and runs it for at most 300 seconds. It is not part of CI.

Messages model
==============

What is modelled
----------------

Each line has one cache frame with its tag (valid, full-valid, generation, owner, shared, dirty mask, poison), its leaf bit and its MSHR (pending, keep mask, generation of the fetch). Each slice has the per-context summaries of its one group, the pass vector, the scan (row read, then one flush per frame, each checking the tag again) and the counts of dirty frames per context and of shared dirty frames.

The scope engine keeps, per context, a queued release (later releases merge into it), a release in the running pass and a draining release. It keeps two counters and two sticky statuses per context and for the shared lines, the per-context record of failed shared-line writes, the generation with the scrub base and a scrub that walks the sets, the range walk, and one system-scope atomic at a time. Passes, empty releases that skip the scan, epoch flips and completions follow the plan, with the rules below.

Each link has one read and one write tracker, one queue per slice and link pair with two entries and one aside slot, and the same-line rule at the queue head. Requests are aged from their entry into the link, so a request may expire in its queue, in the aside slot or in its tracker. An expiry counts as one of the run's faults, except behind an answer that will never come, where it is free. A tracker that times out answers its requester and stays held, with its same-line entry, until the late answer arrives. After a reset of the bridge alone the link runs the link-reset handshake while the socket still holds old requests.

Each socket's home agent holds up to two requests and answers them in any order. It may refuse a write with or without applying it, answer a read with poison, or lose an answer. A write of a poisoned line is answered with POISON. A read answered with good data after a poisoned one stands for a line that the host has repaired. A CPU agent reads the home image whenever a release that covers the watched store has completed (see Checks).

A poisoned answer marks the frame, and a marked frame refuses loads while it is current or dirty. A load of a clean marked frame that an acquire has made stale fetches it like any stale frame, and the fetch clears the mark, which a poisoned answer to it sets again. The mark also goes when the frame leaves the cache.

The GPU side issues device-scope and system-scope stores, device-scope loads, system-scope atomics, evictions, releases, acquires and range invalidations, each at any time.

Abstractions
------------

* One store to line 0 byte 0 is chosen as the watched store, at any point of any run. Every copy of that byte (in the cache, in a request, in an answer, at home) is held as old or new relative to it, which is enough to see any byte older than the watched one. Contexts are a scalarset.
* Generations are held as ages relative to the current one, and epochs as current and draining, so that equal states compare equal. Two generation values are enough for the scrub window to matter on every second acquire.
* A status is ok or failed. Which failure was worst is not checked.
* A socket's answer reaches the bridge in the same step as the socket produces it. Credits are not counted: a request is sent when the socket has room.
* Line 1 takes whole-line device-scope stores and evictions only. It is there to load the counters, queues and trackers that line 0 shares with it.

Configurations
--------------

Six start states fix the configuration of a run. All six are explored in one run of ``make model``. The budgets bound how many GPU operations (stores, load misses, atomics, evictions) and commands (releases, acquires, range invalidations) a run may issue, which keeps every run finite while every interleaving within the budget is explored.

.. list-table::
   :header-rows: 1
   :widths: 14 24 10 10 8 8 26

   * - configuration
     - layout
     - operations
     - commands
     - faults
     - resets
     - used for
   * - release
     - line n in slice n and socket n
     - 3
     - 2
     - 0
     - 0
     - passes, epochs, data, acquire and scrub
   * - queue
     - both lines in slice 0 and socket 0
     - 3
     - 2
     - 0
     - 0
     - shared link queue, aside slot, tracker contention
   * - fault
     - split
     - 2
     - 2
     - 1
     - 0
     - errors, poison, lost answers, timeouts, aging
   * - reset
     - split
     - 2
     - 2
     - 0
     - 1
     - reset in mid-traffic, link-reset handshake
   * - shared failure
     - split
     - 4
     - 2
     - 1
     - 0
     - device stores, evictions and releases only
   * - poison
     - split
     - 3
     - 2
     - 1
     - 0
     - loads and system-scope stores of line 0, releases and acquires only, and the one fault is a poisoned read

Pipeline model
==============

The slice has one set of two ways, so both lines meet in one set, with the tags (valid, line, full-valid, generation, dirty, owner, shared), the byte-dirty masks and the watched byte in the data array, the leaf bitmap, the owner plane, the per-context summaries, one MSHR CAM entry and keep mask per way, the port request register, a replay buffer for secondary loads, the fill buffer, the release pass with its scan, the acquire with the generation window, and the scrub.

Stages
------

The model has the four lookup stages and a data write-back cycle for operations that write the data array:

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - stage
     - name
     - work
   * - 0
     - arbitrate
     - a replay, then the scrub while an acquire waits on it, then the scan's flushes, then the port, then a due scrub
   * - 1
     - tag read
     - reads the set's tags (1R1W macro, read before the cycle's write)
   * - 2
     - compare and data address
     - hit or miss, MSHR CAM lookup, way choice, tag write, keep bits, MSHR allocation
   * - 3
     - data read
     - reads the way's data and dirty mask (single-port bank)
   * - 4
     - data write
     - writes data and mask, and in the same cycle the leaf bit, owner plane and summary. The store's B, or the flush's write and counter increment, leave here

Only these stalls and bypasses are modelled:

* Stage 1 holds while stage 2 writes the set's tags, and reads again in the next cycle (hazard interlock).
* Stage 3 waits while its bank is written by stage 4 or by a fill (bank conflict stalls the younger operation).
* The MSHR CAM is read live in stage 2, so a pending frame is seen in the cycle after its allocation.
* A fill uses the data bank for one read and one write cycle and never a lookup slot. It writes the bytes outside the keep mask and answers the load that allocated the MSHR.
* A load that meets a pending frame goes to the replay buffer and looks up again after the fill.

The pipeline model's budget is two port operations, one release and two acquires. Line 1 takes whole-line stores and loads of byte 0. Acquires bump the generation between lookups, and the compare stage uses the generation of its own cycle.

Checks
======

.. list-table::
   :header-rows: 1
   :widths: 30 55 15

   * - property
     - how it is checked
     - model
   * - no dirty byte absent from the leaf bitmap and its writers' summaries
     - invariant on every dirty frame: leaf bit set, and each writer's summary set or the running pass still owing the frame
     - both
   * - no release completes while an earlier write of its context is unacknowledged
     - assertion at completion: no unanswered write carrying the context's bytes that was issued before the release's epoch flip
     - messages
   * - no clean line survives an acquire
     - invariant on the frames (messages) and assertion on every load hit (pipeline) that clean bytes come from a fetch after the last acquire
     - both
   * - a load sees the last release it must observe
     - a load by the watched store's context, or by a context whose acquire followed a covering release, returns the watched byte or newer, unless the byte was lost or the fill was poisoned. A load that fetches a line once marked poisoned is checked in the same way
     - both
   * - a poisoned line is fetched again once stale
     - invariant: a load is refused only on a dirty line or on one fetched since the last acquire. Assertion on every fill that is not poisoned: the line is not marked
     - messages
   * - home image after a release
     - the CPU agent's read: after a covering release reports ok, home holds the watched byte or newer
     - messages
   * - failures are reported
     - once the watched byte is lost, a release of its context reports a failure no later than the first covering release
     - messages
   * - range invalidation
     - an INV_RANGE that reports ok leaves its line's latest bytes at home
     - messages
   * - a pass writes what it owes
     - at the slice's done marker, a store answered before the release was accepted is at home
     - pipeline
   * - same-line writes applied at the home in order
     - each write carries the count of older live writes of its line, which must be zero when the socket takes it
     - messages
   * - one line in one way
     - invariant on the set
     - pipeline
   * - no deadlock
     - messages: a state other than the drained one with no rule enabled is an error. Pipeline: liveness, the pipeline can always drain
     - both
   * - acquire not starved
     - an acquire waits at most 6 cycles for the scrub
     - pipeline
   * - counts of dirty frames
     - the per-slice counts equal the tags
     - messages
   * - no unexpected message
     - an answer for a free tracker, a reset acknowledgement out of turn, or an answer from before the reset reaching a tracker is an error
     - messages

A covering release is a release of the watched store's context accepted after the store's response.

Results
=======

Measured with ``make model`` on the 8-core build machine while other jobs shared it. Generating and compiling the two checkers took 181 s more in that run, which is not part of the 300-second limit.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - model
     - states
     - rules fired
     - run
   * - messages
     - 7,435,068
     - 31,097,589
     - 155 s
   * - pipeline
     - 436,222
     - 862,242
     - 13 s

Every invariant, assertion and cover passed, and neither model deadlocked. The messages model's run time follows the machine's load, and it took 271 s in a run of ``make model`` under a heavier load. The poison configuration alone, run outside ``make model`` from a copy that starts only in that configuration, has 129,932 states. The pipeline model was also run once outside ``make model`` with a budget of three port operations: 13,346,870 states, 551 s, no error.

Covers
------

Each case of the design review is reachable, and every cover below was hit in the last run (a cover that is never hit fails the run).

.. list-table::
   :header-rows: 1
   :widths: 8 77 15

   * - case
     - covers
     - model
   * - R1
     - read waits aside behind a write of its line. Request passes a request waiting aside
     - messages
   * - R2
     - system atomic writes back a dirty line. Store allocates a line whose far atomic is outstanding
     - messages
   * - R3
     - scrub clears a pending frame's full-valid. Fill lands on a frame whose full-valid the scrub cleared
     - both
   * - R4
     - release accepted while its context's pass runs. Empty release drains a shared write
     - messages
   * - R5
     - late write answer frees a held tracker. Late read answer dropped
     - messages
   * - R6
     - reset with requests at a socket. Completion dropped while waiting for the reset acknowledgement
     - messages
   * - R7
     - scrub pass opens the window for a waiting acquire (messages). Acquire waits for the scrub (pipeline)
     - both
   * - R8
     - range walk meets a pending frame. Scrub clears a pending frame's full-valid. Load meets a pending frame
     - both
   * - S1
     - range walk waits for writes of other contexts. Range walk reports a failed write it drained
     - messages
   * - S2
     - write-through over another context's dirty line counted as shared
     - messages
   * - S3
     - request waiting aside expires behind a lost answer
     - messages
   * - S4
     - failure of the watched byte reported (failed shared-line writes included)
     - messages
   * - S5
     - empty release drains a shared write, which sits in the rule by which an empty release skips the scan
     - messages
   * - other
     - store lands behind the scan pointer. Flush finds its frame changed since the row read. Poisoned line written back. Load of a poisoned line refused. Load fetches a poisoned line that an acquire made stale. Load that must see the watched store refetches a line once poisoned. Far atomic cancelled after its writeback failed. Tag read waits for the tag write of compare. Data read waits for its bank. Store to a pending frame sets keep bits. Store updates a frame whose flush is in the data stages. Row read in the cycle a store writes the leaf bitmap. Pass starts in the cycle a store sets its summary. Load of a stale line allocates over its dirty bytes. Acquire waits for a fill of the generation it would reuse
     - both

What the models leave out
=========================

* Sizes: two contexts, two lines, two sockets, one group per slice, one read and one write tracker per link, two-entry link queues with one aside slot, two generation values, and the budgets above. The context-ALL release and REL_ACQ (a release then an acquire) are not modelled as commands of their own.
* Status is ok or failed, and the count of lines written is not kept.
* Credits and the completion channel's own delay, beyond the order of the link-reset acknowledgement behind older answers.
* Device-scope atomics (a load and a store of one operation in the slice), system-scope loads, the inbound host path, the registers, the command and completion queues, and victim choice (evictions happen at any time instead).
* Secondary reads joining an MSHR's waiting list: in the pipeline model they replay after the fill, and in the messages model a load waits while its line is pending.
* Line hash collisions in the aside queue (a request of another line with the same hash only stands aside behind the one it collides with).
* After a reset, the watched store is dropped and checking starts again with a new one, so releases completed before the reset are not checked after it.
* After a release of the watched store's context reports a failure, that store is no longer checked.
* The pipeline model has no eviction, system-scope operation, link or poison: a flush reaches home in its data-write cycle, and a fill carries home data as of its fetch or later. The poison mark and its rule are checked in the messages model only, and the order of the compare stage's mark clear against a poisoned fill's tag write in the same set is not checked by either model.

Findings
========

The models settled three rules, each with a directed test, and a few rules of the scope engine that no other document states.

Far atomic behind a failed writeback
------------------------------------

A system-scope atomic writes back the dirty bytes of its line and sends the far atomic behind that write. When the writeback is refused, expires in its queue or times out, the far atomic must not run, because it would read home data without the written-back bytes and the line's dirty bytes would be gone. The link cancels the far atomic, which is still waiting behind the write under the same-line rule, and the atomic answers SLVERR.

Directed test: context 1 stores line X at device scope. Context 1 then issues a system-scope atomic to X. The home agent model answers the writeback WR of X with ERR. Expected: no ATOM for X leaves the link, the atomic's R and B carry SLVERR, and the next REL of context 1 completes with status link error. Run it also with the WR held past the TIMEOUT, and with every write tracker held so that the WR expires before it is sent (timeout status in both).

Range invalidation over a failed write
--------------------------------------

INV_RANGE drains every context's epochs. Its completion reports the worst status of every write the walk drained, and the sticky status stays for the next releases, so a range is never dropped with its bytes missing while the command reports ok. This is the wording of the interface specification's status table ("a write drained by the operation").

Directed test: context 1 stores line X at system scope. The home agent model holds the write-through of X past the TIMEOUT. INV_RANGE over X is pushed after the store's B. Expected: INV_RANGE completes only after the write-through has timed out, with status timeout, and the next REL of context 1 also reports timeout. Repeat with ERR in place of the delay (status link error).

Secondary reads ahead of the scrub
----------------------------------

Every secondary read leaves compare (microarchitecture note, Ordering inside the pipeline). A secondary read held in compare until its fill would hold the scrub slot queued behind it, and an acquire that waits on the scrub would then wait for the fill, although lookups never wait on fills.

Directed test: a load of line X misses and the home agent model holds its DATA. Two more loads of X from other ports follow, then 20 back-to-back ACQs, with the ports otherwise idle, so that some ACQs wait on the scrub. Expected: the first 15 ACQs complete while the DATA is held (the 16th would reuse the fetch's generation and waits for it), and the loads of X return once the DATA is released.

Other rules
-----------

The models follow the interface specification on failure reporting (Sticky status, Range invalidation), on the link-reset acknowledgement, which arrives behind every completion that the socket sent before it (Link reset), and on writes refused with ERR or answered POISON. They follow the microarchitecture note on the order of reads and writes inside the pipeline (Ordering inside the pipeline) and on the acquire's wait for the scrub (Release). These rules of the scope engine are stated only here:

#. An epoch flip of a pass waits until every context of the pass has no release still draining and an empty draining epoch. A flip of the shared epoch finishes the shared-line wait of every release still waiting on it. Only a waiting range walk takes that epoch's status, because every context already holds a shared-line failure in its own record, and taking it twice would report it twice.
#. When a range walk has drained a context's epoch, the status left there moves to the context's current epoch at its next flip, so the next release of that context reports it.
#. A release that skips the scan (S5) leaves its context's summary bits as they are.

Planted faults
==============

Each known fault of the review and two faults of the poison rule were planted in copies of the messages model outside the repository, and each copy was run with the same compiler flags. Depth is the number of rules in the counterexample.

.. list-table::
   :header-rows: 1
   :widths: 38 8 8 46

   * - planted fault
     - found
     - depth
     - failing check
   * - R1: a read leaves the link queue ahead of an older write of its line
     - found
     - 5
     - a load by the watched store's context returns the old byte, because the fill installed home data as clean
   * - R2: the system atomic drops its line only when the far atomic is answered
     - found
     - 7
     - home image after a release: a store that landed before the answer was dropped
   * - R4: a release with an empty summary and zero counters completes at once
     - found
     - 4
     - home image after a release
   * - R5: a timed-out write tracker is freed
     - found
     - 4
     - the late answer reaches a free tracker. With such answers dropped silently, the same-line order at the home fails at depth 6
   * - S2: a write-through is counted only against the storing context
     - found
     - 5
     - release ordering: the release completes while the write-through over its bytes is unanswered
   * - S3: requests are aged only once sent
     - found
     - 9
     - deadlock: a lost answer holds the tracker, the next write to the line stays aside, and the release never completes
   * - S1: the range walk completes after its own writes only
     - found
     - 7
     - range invalidation completed before its line reached home
   * - a marked line refuses every load, also when it is clean and stale
     - found
     - 5
     - a load is refused on a clean line poisoned before the last acquire. The acquire overtook the fetch, so the poisoned answer marked a stale line
   * - the fetch of a marked line keeps the mark
     - found
     - 8
     - a clean fill left the line poisoned, on the good answer to the load that fetched the line again after an acquire

Formal proofs of units
======================

The models above check the protocol. A few units of the RTL also have properties that random simulation reaches poorly (order, exclusive ownership, nothing lost or duplicated, progress within a bound), and these are proved on the RTL itself with SymbiYosys. ``make formal`` runs the jobs of ``dv/formal`` and is part of CI. Each harness drives one unit from reset with free inputs, constrains only what the unit's neighbours guarantee, and checks with immediate assertions, because Yosys (through ``read_slang``) takes no other kind. Every property is also written as a concurrent assertion in the unit's bound checker under ``rtl/checkers``, so the unit tests check it at full size in simulation.

Queues are checked by two tracked words. The solver picks two data values, and the harness assumes each is pushed at most once, the first before the second. It counts the entries ahead of each tracked word as it is pushed and as entries leave, so a tracked word must appear at the head exactly when that count reaches zero, and the second must leave after the first. With the value free, this covers every entry, and it shows that no entry is lost, duplicated or reordered.

What is proved
--------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Properties
     - Method
   * - ``bth_fifo``, flop ring
     - 3 entries of 2 bits
     - Order and integrity by the tracked words. The count equals the entries held, ``full`` and ``empty`` follow it, and ``push_ready`` is ``!full``. A held entry is shown at once, and a shown head holds until taken.
     - unbounded, ``abc pdr``
   * - ``bth_fifo``, RAM body
     - 3 entries of 2 bits, behind the 32x46 register-file model
     - As above, except that a held entry is shown within one cycle.
     - unbounded, ``abc pdr``
   * - ``bth_ram_queue``
     - 4 entries of 2 bits, in flops and in the 32x46 model
     - Order and integrity. From the second cycle after reset ``push_ready`` is high exactly while fewer than 4 entries are held. A held entry is shown within one cycle, and a shown head holds until taken.
     - unbounded, ``abc pdr``
   * - ``bth_rr_arb``
     - 4 and 5 requesters
     - The grant is one-hot and goes only to a requester, and some requester is granted whenever one requests. A held request is passed over by at most N-1 accepted grants, so with every grant accepted it is granted within N cycles.
     - unbounded, ``abc pdr``
   * - ``bth_link_track``
     - 128 read and 128 write trackers
     - A tracker is allocated only while no one owns it, and only a completion frees one. A read completion frees the tracker it names in its arrival cycle, by its table read. A write completion frees it by its lookup in the next cycle, if the tracker was owned when the completion arrived and the lookup of the completion before it did not free it in that cycle. A completion that the answer side drops, as it drops a data completion that finds no buffer row, is not fetched and frees nothing. The free bitmaps equal a model of the trackers handed out and not yet freed, and the live flag that the lookup takes from the arrival cycle equals the model's.
     - unbounded, k-induction (``smtbmc yices``)
   * - ``bth_link_issue`` with ``bth_link_aside``
     - one slice, 4 aside rows in flops, 4 line slots, 4 modelled write trackers, data fields cut
     - Departures: each tracked request leaves exactly once (sent on rd or wr, or taken by a discard slot), from the slice head or from the aside head at its own place in the aside order, and nothing else carries its mark. Nothing is sent while a write of its line key is outstanding. Order: two requests of one line hash leave in the order they entered, never in one cycle. Fences: a far atomic behind its marked writeback is sent only after that write was acknowledged, and a far atomic that is not behind a failed writeback is discarded only once it has expired.
     - unbounded: departures by ``abc pdr``, order and fences by k-induction (``smtbmc yices``, depth 3), fences in ``make formal-long``
   * - ``bth_link_issue`` with ``bth_link_aside``, progress
     - one slice, 4 aside rows in flops, 4 modelled write trackers, data fields cut
     - Under the fairness assumptions given in Progress of the aside head, the aside head is sent or discarded within H + 2 + G cycles of reaching the head, which is 7 cycles at H = 4 and G = 1. An expired aside write never gives its slice's discard to the slice head. An aside head that is free to leave (its line free and its channel open, or expired with its discard slot ready and not taken by another slice) leaves in that cycle.
     - unbounded, k-induction (``smtbmc yices``, depth 3, ``link_aside_progress``). With a bound of 6 the tight task fails at step 11 as expected (``link_aside_progress_tight``, bounded, 16 steps, ``make formal-long``)
   * - ``bth_link_issue`` with ``bth_link_aside``, reset
     - as the departures task, with reset in any cycle
     - No request that entered before a reset is sent, or taken by a discard slot, after it. In the first cycle after a reset the aside queue holds nothing, no line slot is live, no fence is set and no age is held. Every tracked request leaves exactly once across resets.
     - unbounded, ``abc pdr`` (``link_aside_reset``), with a cover run (``link_aside_reset_cover``)
   * - ``bth_link_issue`` with ``bth_link_aside``, reset at full depth
     - as the reset task, with the builds' 32 aside rows in the register-file models
     - The properties of the row above.
     - bounded, 10 steps from reset (``smtbmc yices``, ``link_aside_reset_rows``)
   * - ``bth_link_issue`` with ``bth_link_aside``, behind the aside head
     - as the progress task
     - Under the fairness of the progress task, a request that stands aside behind p others leaves within (p + 1) W + 1 cycles of standing aside, where W = H + 2 + G is the aside head's bound at one slice (7 cycles, so 29 at p = 3, the most that 4 rows hold).
     - unbounded, k-induction (``smtbmc yices``, depth 3, ``link_aside_behind``, ``make formal-long``)
   * - ``bth_link_issue``, two slices
     - two slice queues, 2 aside rows each in flops, 4 line slots each, 4 modelled write trackers, slice 1's lines sharing their hashes with slice 0's, the tracked requests in either slice
     - The departure, order and fence properties of the one-slice row, for the requests of either slice. Nothing is sent while a write of its line key is outstanding, from either slice, and the trackers take the key of the write on the wire. A discard slot takes no request while another slice offers an older one of its class. A slice whose expired write stands aside while its expired read or far atomic is at the slice head offers only the write, so the fill slot never takes that read, and the write slot leaves out the slice that the fill slot took. A free aside head is passed over at most once by the round robin between two cycles in which it is blocked on its line or held for an older request of its line key in the other slice, and leaves in the next free cycle, and a free expired aside head leaves at once.
     - unbounded, k-induction (``smtbmc yices``, depth 3): ``link_aside_two_order`` (departures and order), ``link_aside_two_fences`` and ``link_aside_two_rounds``, in ``make formal-long``, with a cover run (``link_aside_two_cover``)
   * - ``bth_link_issue``, two slices, progress
     - as the row above
     - Under the fairness of the progress task, with its E counting expired requests of the other slice that take the aside head's discard slot first, and with no live request of the aside head's line key at the other slice's aside head or slice head that is as old as it or older while it waits unexpired, the aside head is sent or discarded within H + 3 + (E + 2) G + E cycles, which is 11 cycles at H = 4, G = 1 and E = 1. While it waits unexpired, no write of its line key leaves the other slice.
     - unbounded, k-induction (``smtbmc yices``, depth 3, ``link_aside_two_progress``, ``make formal-long``). With a bound of 10 the tight task fails at step 15 as expected (``link_aside_two_progress_tight``, bounded, 16 steps)
   * - ``bth_port_order``
     - 128 slots and 256 IDs, with issues to slots 0 to 3 and IDs 0 and 1
     - Every taken line, head, waiting successor and successor read from the link RAM is the oldest live slot of its ID, and a successor has the ID of the slot taken before it. A successor is never a head, and an issued slot is in no list. Only live slots are listed or offered, and only live slots are live tails, except a successor taken in the previous cycle. The pick is an answered head. An oldest slot that is not listed is in the link pipeline, is the successor being read, or is a slot whose link was undone. It is listed within 2 cycles, and a held one is shown within 2 cycles once a younger slot of its ID follows it or its hold is clear.
     - bounded, 10 steps from reset (``smtbmc bitwuzla``), with a cover run
   * - ``bth_port_order``, init walk
     - 128 slots and 256 IDs, the RAMs' read data free
     - From reset, row N of the tail RAM is written empty in cycle N, and nothing else writes the tail RAM until the walk ends. The walk ends exactly 256 cycles after reset and stays ended, and when it ends every other register still holds its reset value and nothing is offered. The port issues nothing before the walk ends, and answers are free.
     - unbounded, ``abc pdr``
   * - ``bth_xbar_rsp``
     - 2 slices and 2 ports, the response cut to its port, status, the slice and a 2-bit tag
     - A port shows only its own responses, and shows one exactly while one is in flight to it. Order and integrity of each slice-to-port stream by two tracked responses, so nothing is lost, duplicated or changed. A waiting port keeps what it shows, ready is raised only with a response, and a slice holds at most two.
     - unbounded, ``abc pdr``
   * - ``bth_scope_counter``
     - one slice and one link, behind the engine's input register, for a context and for the shared lines
     - Only the current epoch and the one before it hold writes. When the old epoch tests drained it holds no write, and no write stamped with it can still arrive.
     - unbounded, k-induction (``smtbmc yices``)
   * - ``bth_slice_mshr`` with ``bth_slice_mshr_fill``
     - 4 MSHRs, two of them tracked, the payload RAM's read data free
     - The live flag follows the model. No MSHR is allocated while live, unless it is released in that cycle. An MSHR is released, and marked filled, only while its fill is in the engine, so each allocation is released exactly once. The commit stage sees an MSHR live only while it holds the commit's frame. A fill's tag write leaves the tag and the valid bit alone. With the bank, tag port and response port granting at once, a fill releases its MSHR within 12 cycles of its acceptance.
     - unbounded, ``abc pdr`` (``mshr_small``)
   * - ``bth_slice_mshr`` with ``bth_slice_mshr_fill``
     - 4 MSHRs, two of them tracked
     - Two live framed MSHRs never hold one frame.
     - unbounded, k-induction (``smtbmc yices``, ``mshr_frame``)
   * - ``bth_slice_mshr`` with ``bth_slice_mshr_fill``
     - 128 MSHRs, two of them tracked, the payload RAM's read data free
     - The properties of the two rows above.
     - bounded, 20 steps from reset (``abc bmc3``), ``make formal-long``
   * - ``bth_slice_tag_lookup``
     - full size, any tag row, MSHR view and operation
     - A secondary miss joins only the pending MSHR of the way that holds its line. A new pin takes an unpinned way, leaves one way of the set unpinned and writes the line's tag there. No command changes the tag or the valid bit of a pinned way.
     - unbounded, one step, because the stage is combinational (``smtbmc yices``)
   * - ``bth_slice_tag_array``
     - full size, one tracked set, the RAM's read data free except for reads of that set
     - The compare stage's view of its set is the row as written through the tag port up to the previous cycle, with the fill engine's and the commit stage's writes of the cycle added.
     - unbounded, k-induction (``smtbmc bitwuzla``)
   * - ``bth_slice_tag_pipe`` (tag read, compare and commit stage registers, tag array, compare logic) with ``bth_slice_data_commit``, ``bth_slice_mshr`` and ``bth_slice_mshr_fill``
     - 512 sets, 8 ways and full 33-bit tags, 4 MSHRs, one tracked set, the tag RAM's read data free except for reads of that set
     - Every append goes to an MSHR that is live and, for the tracked set, whose line at the commit of its allocation is the appended line. Every live framed MSHR of the set pins a way that holds its line, counting the commit stage's write. A waiting append's way holds its line, and the compare stage sees the row with every earlier write.
     - unbounded, k-induction (``smtbmc bitwuzla``, depth 1), ``join_prove`` in ``make formal-long``
   * - ``bth_slice_tag_arb``
     - full size, every neighbour free
     - A retry at the queue head that waits for a free MSHR and sees one is granted within 23 cycles in which the pipeline takes an operation.
     - unbounded, ``abc pdr``
   * - ``bth_slice_retry``, ``bth_slice_tag_arb`` and ``bth_slice_mshr``, the wait for a free MSHR
     - 4 MSHRs, a retry queue of 3 entries (4 slots), starvation after 2 releases, the tag pipeline's read, compare and commit stages modelled with free stalls and free outcomes (every load or atomic may need an MSHR or push a plain retry), the other sources of the arbiter and the fill engine's releases free (a release only of a live MSHR), the enable that lets the compare stage take an MSHR released in the same cycle free (the slice ties it high)
     - A reserved retry finds a free MSHR at the compare stage. A followed retry that waits for a free MSHR, once it has seen after its starvation as many releases as it was owed then (one for each reserved retry in flight and each waiting entry ahead of it, and one for itself), has enough free MSHRs in every cycle until it is granted (one for each reserved retry in flight, each waiting entry ahead of it and itself). The queue takes every push, and the harness's order model, in which every waiting entry ahead of a starved one starves with it, agrees with the queue's count, its head and the head's starved flag.
     - bounded, 16 steps from reset (``abc bmc3``, ``retry_bound_bound``, ``make formal``)
   * - ``bth_scope``
     - 2 contexts, one slice and one link, command queue idle, tags cut to 3 bits, at most 3 operations in flight
     - Every completion belongs to an operation in flight, and only the current epoch of each counter and the one before hold writes. A tracked release completes once, two system-scope releases of one context complete in acceptance order, and at its completion the first one has no write of its context or of the shared lines outstanding in an epoch up to its reference. An empty release completes within 24 cycles of its acceptance.
     - bounded, 16 steps from reset (``smtbmc bitwuzla``), ``make formal-long``
   * - ``bth_scope_release`` with the counters
     - 2 contexts and the shared lines, one slice and one link, behind a copy of the engine's input register, the command slots and the range walk free
     - A group completes only after it has flushed (started clean, or its pass ended), after a flip of each of its counters since then, and with no write of those counters outstanding in an epoch up to the one current at the flush. A pass starts only for an open group that has not flushed, and one at a time. A group that is not open starts in the cycle a release of it is queued, releases join an open group only before it flushes, and a group of context ALL takes no join. Tasks ``bound`` and ``bound_writes``: a group that starts clean completes within 19 cycles of its start.
     - unbounded, ``abc pdr``, ``make formal-long``
   * - ``bth_scope_release`` with the counters
     - 2 contexts and the shared lines, one slice and one link, at most 3 writes per counter and epoch, the command slots free, the range walk held to its drain rules
     - With no failed acknowledgement so far, every group completion reports ok.
     - unbounded, ``abc pdr`` (``scope_release_status_ok``), ``make formal``
   * - ``bth_scope_release`` with the counters
     - as above
     - For any one failed acknowledgement, also one that follows others, every group completion that owes it reports that status or a worse one. While the picked failure is the only one so far, every completion reports exactly what it owes, so a failure is never reported to a group that does not owe it and never twice to one context.
     - bounded, 34 steps from reset (``smtbmc bitwuzla``, ``scope_release_status``), ``make formal-long``
   * - ``bth_scope_slots``
     - 2 contexts, command queue idle, tags cut to 3 bits, at most 3 operations in flight
     - Every completion belongs to an operation in flight. A tracked operation is held in exactly one slot or in the completion register from its acceptance until it completes, and it completes once. Two system-scope releases of one context, or of context ALL, complete in acceptance order, whether each is a plain release or a REL_ACQ. A plain release accepted while no release of its context or of context ALL is held is queued for its group from the next cycle, and its completion leaves 2 cycles after the group completes, also when acquires, device-scope operations and releases of the other context are in flight beside it and acquires finish together on one bump. The tracked operation's completion carries the status and lines of the group completion that ends its slot's active state when it is a system-scope REL or REL_ACQ, and ok with 0 lines otherwise.
     - unbounded, k-induction (``smtbmc yices``), ``make formal-long``
   * - ``bth_scope_range``
     - 2 slices, and 1 slice in the small build's package, 2 contexts and the shared lines, full line addresses and 512 sets, behind a copy of the engine's input register, slices and counters free within their rules
     - The walk offers operations, holds counters and completes only while a command runs, and it is idle exactly while none runs, also after a reset in any cycle. An operation waits with its payload until its slice takes it. Every operation carries exactly the command's range, ended early at the top of the address space, and a line operation goes to the line's own slice and lies in the range. No line is visited twice, and at completion every line of the range has been visited, by its own operation or by its set's operation in its slice. The walk completes only after every slice has shown idle since its last operation, and then every counter has flipped and drained. Its lines are the writebacks the walk counted, and its status is the worst acknowledgement that passed the engine's input from its start to the cycle before its completion. Task ``bound``, with no write at all: the walk completes within one cycle per line of its length, at most 1,024, plus 24, counting only cycles in which every slice is idle and takes what it is offered.
     - unbounded, k-induction (``smtbmc yices``, depth 3), ``scope_walk_prove`` and ``scope_walk_bound``, and ``scope_walk_prove_small`` and ``scope_walk_bound_small`` for the small build, with a cover run. The status of one drained write is a bounded search of 24 steps (``scope_walk_status``, a registered test)

The order table's harness takes at most one slot a cycle, the pick or the successor only while it is offered, and a head by name only while it is offered and is not the pick, because the engine names the head whose answer arrives in that cycle. A slot is issued again no sooner than two cycles after its take, since it is released from the read or retire stage and then reserved, and an answered live slot stays answered. A successor waiting in its register counts as a listed and shown slot, as in the bound checker. The bound of 2 cycles is what the link pipeline gives. A slot is live in the model from the cycle after its issue and is linked or made a head two cycles later, when it leaves stage B. A link undone by a successor take in the same cycle makes the slot a head one cycle after it becomes the oldest, and a waiting successor that is passed over goes back to the heads in the next cycle. A held head loses its live-tail flag when the younger slot leaves stage B, two cycles after that slot is live.

The two scope jobs split the engine where the command slots meet the release groups, and each harness models the other side by the rules that side keeps. The slots harness lets a group start only while a release of it is queued, and complete only after it started and never in its start cycle. The release harness lets the slots offer releases of every kind in any cycle, each marked as a lead release or not, and the range walk request flips at any time, which covers whatever the slots and the walk do. Each harness drives the other part's signals directly, so the short wiring in ``bth_scope`` between them (the input register, which the release harness copies) is checked by review only. Writes follow the counters' proof: a write is stamped with an epoch its counter showed within the settle time, and is acknowledged once.

Together the two jobs give the engine's rules at two contexts. A release is accepted before its group starts or it joins the group, and the group flushes no earlier than that, so at its completion no write of its context or of the shared lines counted in an epoch up to the one current at its acceptance is outstanding, and its own pass's writes have drained too. An empty release, accepted while no release of its context or of context ALL is held, with its context and the shared lines clean and no write of either counter outstanding, is queued in the next cycle. Its group starts in that same cycle, because the group is idle, and completes at most 19 cycles later. The completion leaves 2 cycles after that, so the release completes within 22 cycles of its acceptance, inside the 24 cycles of the interface specification. The 19 cycles are the settle time twice (a flip of its counter made just before the start by another group or by the range walk must settle before the group's own flip, which settles in turn), the request and drain cycles, and a cycle each lost to the completion of the other context and of an ALL group in the completion pick. With a bound of 18 the proof finds that case, and the cover run reaches a completion at the bound. The bound task lets no write arrive at all. The bound_writes task lets writes of the other context's counter arrive and be acknowledged in any cycle, so that the other context's groups can start clean and then wait for a write, and proves the same 19 cycles. Writes of the empty release's own counter and of the shared counter are left out of both, because with them the release would not be empty. At two contexts one older group that waits for a write costs the empty release at most one cycle, which the 19 cycles allow, so the case of several such groups, each ready beside the empty release, is not reached by the proof. The scope unit test empty_beside_late_writes covers it. The microarchitecture note's budget of 13 cycles (Budgets), which is what an empty release takes on a quiet engine, leaves out a flip that is still settling at the start.

The whole-engine job (``scope``) runs the command slots, the release groups, the range walk, the acquire unit and the counters together, against one model of the outstanding writes of each counter epoch. It keeps at most three operations in flight, as the slots proof does, which roughly halves the solver's time per step. ``abc pdr`` did not close it, so it is a bounded proof of 16 steps from reset under ``smtbmc bitwuzla``, and each step past 12 costs about twice the step before. A tracked system-scope release first completes at step 15. A copy of the harness that asserts that the first tracked release never completes, searching steps 14 to 19, fails at step 15. So does the same copy for the empty release, searching from step 12, and for a first release that completes after a flip of its context's counter since its reference, searching step 15 only, so the drain check meets a completion whose reference epoch was flipped and could still hold a write. The same copy for the second tracked release passes 16 steps, so no second release of a context completes within the depth and the order rule is not reached. The empty-release bound of 24 cycles cannot be exceeded within 16 steps either. Both rules rest on the two part proofs.

The slots harness pairs a REL_ACQ with a later plain release of its context or of context ALL, and the order property holds for every pair. The second release may be done while the first, a REL_ACQ, waits for its acquire, and it is then held until the first is done, so the first posts ahead of it. The rules are those of the microarchitecture note (Posting completions). A release of ALL that waits for a REL_ACQ of any context holds every later release, because a chain of releases from one context to another always passes a release of ALL. From one source, a release also waits for every older release of its contexts, which covers both rules, so the slots proof, whose command queue is idle, sees the REL_ACQ rules only through that wait (planted fault below). The REL_ACQ rules matter across the two sources and are checked in simulation: with them removed from a copy of the RTL, the scope unit test rel_acq_cross_source fails on the small build.

The slots harness tracks any one operation, two releases that must stay in order, and an empty release, each by a tag that no other operation in flight uses. The induction needs invariants that the harness asserts as well: the counts by tag equal what the slots and the completion register hold, age is a strict order over the slots in use and is transitive, a group is open exactly while releases of it are active, a release of context ALL never runs while another waits, and a context release accepted while one of context ALL is outstanding waits behind it. A lead release is older than every other release of its contexts, so two lead releases never share a context. Of the operations of the first posting rank that are older than the empty release, at most two are held while it is queued, at most one is done while its group runs, and none is done once it is done, so it posts in that cycle. The release harness keeps the counters' invariants (each epoch's count, with the event in the input register, equals the model).

The arbiter's bound counts accepted grants, because a consumer that never accepts keeps the grant where it is.

The MSHR table takes its entry count as a parameter whose default is the package's 128, so both builds keep their logic and the harness builds a table of 4. The harness models the compare and commit stages by their rules: the compare stage allocates the MSHR offered to it, a framed one only on an unpinned way of the set it looks up, and the commit stage commits each allocation once and appends only to a live MSHR of its frame with room on the list. The link answers each fetch once. Two MSHRs picked by the solver are followed by a model (free, allocated, fetching, filling). With 4 MSHRs ``abc pdr`` closes the table rules in under a minute. It stalls on the frame rule, because its proof compares the set and way words of two entries bit by bit, so that rule has a task of its own, in which it is one step inductive.

A secondary miss joins the right MSHR through five units: the tag read and compare stages, the tag array, the commit stage, the MSHR table and the fill engine. One harness (``formal_join.sv``, job ``join_prove``) takes all five from the RTL and leaves only their neighbours free. The arbiter offers any operation in any cycle, fills may name any MSHR of the table with any status at any time, and the data banks, the atomic ALU, the link queue and the response port hold or grant as they like. The generation may bump in any cycle. The table is built with 4 MSHRs, while sets, ways and tags keep their full size because they are package constants. The solver picks one set. The harness keeps that set's row as written through the tag port, and the tag RAM returns it in the cycle after a read of that set, as the row was before that cycle's write. Reads of other sets return anything, so operations on other sets see arbitrary rows. They can still allocate, hold the pipeline and release MSHRs, but they allocate only MSHRs of their own set, and the commit stage appends only to an MSHR whose frame is in the appended line's set. The init walk's done flag is cut free and held high, so the tag RAM starts with any contents, including one line in two ways.

The property is the one that ``a_append_live`` and ``a_join_own_line`` check in simulation. An append goes to a live MSHR, and its line equals the line that the commit stage wrote when it committed the MSHR's allocation. The proof is a k-induction of depth 1 on invariants that the harness asserts as well:

* The compare stage's view of the tracked set is the row with every write up to the previous cycle, as the array's own proof shows.
* Every live framed MSHR in the tracked set pins a way that, in the row with the commit stage's write applied, is valid and holds the tag of its line. Before the commit stage has taken the first step of the allocation, that line is the commit stage's own.
* An allocation waiting in the commit stage still owns its MSHR's frame, if the MSHR is live.
* A waiting append's way holds the tag of its line in the row.
* In the commit stage an append writes no tag and allocates nothing, a partial check writes neither tag nor valid bit and allocates nothing, a two-step command allocates, and after its first step a command's tag and valid bits are already in the row.

The proof needs neither the one-MSHR-per-frame rule nor the link's rule that a fetch is answered once, so it covers any order of fills. The commit stage checks that its MSHR is still live and still holds its frame before it appends, and an MSHR that a fill releases early only turns an append into a retry.

The join proof covers the join part of the compare-stage proof (``tag_lookup``) and the view part of the array's proof (``tag_array``) on the real stage registers and their advance rules, and it proves that the commit stage's tag write carries the compare stage's tag and valid bit. The fill engine's tag writes are those of the RTL, not the rule that ``mshr_small`` proves. The ``tag_lookup`` and ``tag_array`` jobs stay in ``make formal`` because they are fast, and because they also cover the pin limit and the view of every set at once. A cover task of the same harness (task ``cover`` of ``join.sby``, run by hand) reaches an append to a live MSHR of the tracked set at step 5 from reset, so the proof is not held up by its assumptions.

Each of the faults below was planted in a copy of the RTL outside the repository and run with the harness's ``bmc`` task, which checks the join property alone, without the invariants, for 12 steps from reset (step 0 is reset).

.. list-table::
   :header-rows: 1

   * - planted fault
     - fails at
   * - the compare stage appends a load that misses to the lowest pending way of its set
     - step 5, an append to an MSHR of another line
   * - the commit stage writes the allocated line's tag with its low bit flipped, while the view shows the intended tag
     - step 6, the same
   * - the array's view leaves out the write that landed in the cycle of its read
     - step 6, the same

The arbiter bound counts the cycles in which the pipeline takes an operation, while the retry at the head waits for a free MSHR and sees one. Those cycles can go to the scan's flushes and an urgent scrub, which take up to three slots in four, and to a due scrub, and in the port's slot the retry yields to a port request up to three times and takes its round-robin turn against the range walk. The bound of 23 is the smallest that holds: with 22 the proof fails at step 24. The harness keeps the queue head steady until it is popped, as the retry queue does.

Run times
---------

``make formal`` runs its jobs in CI with a limit of 600 seconds each. ``make formal-long`` runs, outside CI, the jobs that take minutes, with a limit of 2,400 seconds each. The times below are wall-clock seconds on the shared 8-core machine while other builds ran, with processor time in parentheses where it was taken and the load average where it was noted. Rows that say so were measured on the design of this tree, and the others on earlier trees with the same harness.

.. list-table::
   :header-rows: 1

   * - Job
     - Seconds
   * - ``fifo_flop``, ``fifo_ram``
     - 4, 5
   * - ``ram_queue_flop``, ``ram_queue_macro``
     - 8, 8
   * - ``rr_arb_four``, ``rr_arb_five``
     - under 1 each
   * - ``link_track``
     - 31 (39), on the design of this tree at a load average near 5
   * - ``link_aside_departures``, ``link_aside_order``, ``link_aside_fences`` (``make formal-long``)
     - 43 (29), 30 (24), 78 (66), on the design of this tree at a load average of 13 to 16, as are the rows below up to ``link_aside_two_cover``
   * - ``link_aside_progress``, ``link_aside_progress_tight`` and ``link_aside_behind`` (``make formal-long``)
     - 20 (18), 59 (47), 24 (18)
   * - ``link_aside_reset``, ``link_aside_reset_cover``, ``link_aside_reset_rows``
     - 40 (35), 9 (7), 17 (16)
   * - ``link_aside_two_order``, ``link_aside_two_fences``, ``link_aside_two_rounds``, ``link_aside_two_progress`` (``make formal-long``)
     - 18 (17), 40 (35), 23 (20), 31 (23)
   * - ``link_aside_two_progress_tight`` (``make formal-long``), ``link_aside_two_cover``
     - 702 (643), run alone by the same command as its job beside the ``make formal-long`` run, and 39 (32)
   * - ``port_order_bmc``, ``port_order_cover``
     - 55 to 72, 16 to 20
   * - ``port_walk``
     - 29 to 32
   * - ``xbar_rsp``
     - 16 to 21
   * - ``scope_counter_context``, ``scope_counter_shared``
     - 2 to 3 each
   * - ``mshr_small``, ``mshr_frame``
     - 24 to 54, 3 to 5
   * - ``mshr_bound`` (``make formal-long``)
     - 433, at a load average near 20
   * - ``tag_lookup``
     - 21 to 31
   * - ``tag_array``
     - 49 to 69
   * - ``tag_arb_retry``
     - 7 to 19
   * - ``retry_bound_bound``
     - 49 at 16 steps, at a load average near 10
   * - ``scope_release_cover``, ``scope_slots_cover``
     - 9 to 17, 32 to 56
   * - ``scope_release_drain``, ``scope_release_bound`` (``make formal-long``)
     - 1,525 (306) and 140 (22), three scope jobs at a time at a load average of 17 to 23
   * - ``scope_release_bound_writes`` (``make formal-long``)
     - 200, on the design of this tree while other jobs ran
   * - ``scope_walk_prove``, ``scope_walk_bound``, ``scope_walk_cover``
     - 17, 29 and 2 seconds of processor time, within ``make formal`` at a load average of 10 to 13
   * - ``scope_walk_prove_small``, ``scope_walk_bound_small``
     - 16 and 18 seconds of processor time, in the same run
   * - ``scope_walk_status``, a registered test
     - 186 (136), at a load average of about 15
   * - ``scope_release_status_ok``, ``scope_release_status_cover``
     - 51 (50), 19 (17), each alone at a load average of 14 to 20
   * - ``scope_release_status`` (``make formal-long``)
     - 724 and 608 (545 and 513) at 34 steps, at a load average of 13 to 18, and 1,155 (1,022) at 40 steps beside another solver run
   * - ``scope`` (``make formal-long``)
     - 1,239 and 870 (928 and 824), at a load average of 13 to 20
   * - ``scope_slots_prove`` (``make formal-long``) and ``scope_slots_cover``, with the status properties
     - 106 (100), 26 (21), each alone at a load average of 14 to 20
   * - ``join_prove`` (``make formal-long``)
     - 98 and 114 (85 and 110) alone at load averages of 13 to 21, and 245 (140) while the lint target ran beside it

A bounded proof passes when no property fails within its depth, and the depth is part of its result. ``mshr_bound`` reaches a release of a tracked MSHR after its fill from step 4 on, as a run of a copy of the harness that asserts it never happens showed. The cover runs of the scope proofs (``scope_release_cover``, ``scope_slots_cover``, ``scope_release_status_cover``) run in ``make formal``, so that CI sees both harnesses still reach a completion of every tracked release.

Planted faults in the scope engine
----------------------------------

Each proof of the scope engine fails on a fault planted in a copy of the RTL outside the repository. The copy was run as a bounded proof of its harness, unless the job column names another engine or the proof itself. Range walk and Completion status below give more detail on the walk and status faults.

.. list-table::
   :header-rows: 1

   * - planted fault
     - job
     - fails at
   * - the old epoch tests drained without waiting for the settle time
     - ``scope_release``
     - step 3, the counter no longer matches the writes of its epoch
   * - a context group completes without draining the shared counter
     - ``scope_release``
     - step 11, a completion without a flip of each of its counters
   * - a flipped hold counts as drained at once
     - ``scope_release``, drain
     - step 4, completion with a write of its epoch outstanding
   * - the settle time two cycles longer
     - ``scope_release``, bound
     - step 21, the empty release is late
   * - a context group's completion leaves out its sticky status
     - ``scope_release``, status
     - step 11, a shared-line failure owed and not reported
   * - the range walk's drained status is not folded into the sticky status
     - ``scope_release``, status
     - step 19, a failure that only the range walk drained is never reported
   * - a context group also takes the drained shared epoch's status
     - ``scope_release``, status
     - step 13, a shared-line failure reported twice to one context
   * - the old epoch tests drained without waiting for the settle time
     - ``scope``
     - step 6, writes counted in a third epoch of a counter
   * - a context group completes without waiting for its holds on its own and the shared counter
     - ``scope``
     - step 6, a release completes with a write of its epoch outstanding
   * - a posted command slot is not freed
     - ``scope``
     - step 5, a completion of no operation in flight
   * - completions posted without the age order within a rank
     - ``scope_slots``
     - step 5, the counts by tag no longer equal what the slots and the completion register hold
   * - completions posted oldest first over every operation, with no ranks
     - ``scope_slots``
     - step 6, the empty release still waits in its slot the cycle after it is done, behind two acquires done on one bump
   * - a posted slot stays done
     - ``scope_slots``
     - step 3, more operations held than in flight
   * - a group's completion ends releases of every context
     - ``scope_slots``
     - step 5, a group is open while none of its releases is active
   * - a completed release posts without waiting for older releases of its contexts
     - ``scope_slots``
     - step 6, the second release posted while the first waits for its acquire
   * - the range ends one line past its last line
     - ``scope_walk``
     - step 2, an operation carries a range with one line more
   * - a line walk ends one line early
     - ``scope_walk``
     - step 3, a walk of one line passes its end and offers a line outside the range
   * - a line walk steps on without the slice's ready
     - ``scope_walk``
     - step 3, an operation changes before it was taken
   * - a flipped counter counts as drained
     - ``scope_walk``
     - step 11, completion before the drain after the walk's flip
   * - the walk asks for flips without waiting for the slices' idle
     - ``scope_walk``
     - step 10, the walk holds counters before it drains (an invariant of the induction)
   * - the counter holds keep no reset
     - ``scope_walk`` (``smtbmc yices``)
     - step 1, a counter hold is left over from before the reset while no command runs
   * - the quiet time one cycle longer
     - ``scope_walk``, bound
     - step 27, the walk completes past its bound
   * - a set walk steps on once one slice has taken the set
     - ``scope_walk``
     - step 3, the other slice's operation changes before it was taken
   * - a set walk ends one set early
     - ``scope_walk``, prove
     - the induction step fails on the set walk's invariants, which fails the job
   * - the walk takes the status of the epochs that its own flips end
     - ``scope_walk``
     - step 12 with the invariants left out (``smtbmc yices``), and step 20 in the ``status`` task

Range walk
----------

The range walk (``bth_scope_range``) has a harness of its own (``formal_scope_walk.sv``). The slice hash is a package function, so the walk is built with the slices of the package's build, two in the large build's tasks and one in the small tasks. With two contexts it holds three counters. Line addresses keep their 42 bits and the slices their 512 sets. The command slots start a walk only while it is idle, with any base and any 32-bit length. The slices take an operation and show idle whenever they like. A slice owes the work of an operation from the cycle it takes it until it shows idle in a later cycle, and it counts a writeback of the walk only while it owes work and is not idle, because its increment leaves while the check is still in its commit stage. Reset may come in any cycle after the first. In the ``prove`` task the counters are free, except that a counter flips only with its old epoch drained, which is the rule of its code. What drain ready means is the counters' own proof (``scope_counter``), in which the old epoch holds no write and none stamped with it can still arrive. In the ``bound`` and ``status`` tasks the three counters are the RTL, and the release groups may request flips in any cycle.

The solver picks one line address, and the harness counts its visits, which are an operation for the line or an operation for its set in the line's own slice. The harness decides on its own whether the line is in the range (at or above the base, and fewer than the length lines above it) rather than taking the walk's limit. A set operation visits lines outside the range as well, so for a set operation the harness checks that its base and limit enclose exactly the lines of the range, and the slice skips the others. Completion is checked against the harness's own record. A flip counts only once no slice owes work and no operation is taken in its cycle, any later operation clears the record, and a drain counts only if drain ready is seen in a cycle after that flip. By the counters' proof, every write the walk sent and every write of any context counted before the walk's flips is then acknowledged at completion.

The induction rests on invariants that the harness asserts as well:

* The walk holds the command's base, and its limit is the last line in range.
* A line walk has visited exactly the lines from the base below its pointer. A set walk has visited the sets below its pointer, and the current set in the slices that took it.
* After the walk, every line of the range has been visited.
* The walk's counter holds are live only while it drains, and follow the flips and drains seen since.
* A slice that showed idle in the cycle after it took nothing owes no work.

The bound task adds the age against the walk's pointer, the quiet count and each counter's settle time. With these, k-induction closes at depth 3. The bound of 24 is the smallest that holds, because with 23 ``abc bmc3`` finds a walk of two lines that completes late (step 26). The 24 cycles are 8 from the last operation until the walk asks for its flips (the quiet time, and the slices' idle seen through the input register), up to 7 while a counter that a release flipped just before settles, the walk's own flip, its settle time of 7 cycles and the drain.

The cover run (``scope_walk_cover``) reaches a completion of a three-line walk that visits the tracked line (step 13), of an empty range (step 12), of a walk after a reset in mid-walk (step 15) and of a four-line range that runs past the top of the address space (step 13), and it reaches a set operation held by its slice (step 3). A set walk takes 512 steps, so its completion is shown by the proof only. For the same reason the planted fault that ends a set walk early was run through the proof. The other walk faults were run as bounded searches (``abc bmc3``, and ``smtbmc yices`` for the missing reset), over ranges of at most two lines for the drain, reset and bound faults.

The walk takes its status from the acknowledgements themselves (microarchitecture note, Release), and the interface specification (Range invalidation) names the answers that count, from the acceptance to the last answer of a write the walk must wait for, and the answers that may count.

The ``prove`` tasks check the rule exactly at the engine's input. At completion the status equals the worst acknowledgement seen from the start cycle to the cycle before completion, with the walk's held status equal to the worst so far as an induction invariant. Together with the drain rule of the same proof and the counters' proof, every write that the walk must wait for is acknowledged between its start and its completion, so its status is counted. The ``status`` task checks the two halves as one property for one tracked write, outstanding at the start or written back by the walk, with the three counters of the RTL and release groups that request flips in any cycle. It is a bounded search of 24 steps over ranges of at most two lines, registered as the test ``scope_walk_status``, which took 186 seconds (136 of processor time) at a load average of about 15. ``abc pdr`` did not close it as an unbounded proof, and deeper searches run past the test's limit of 600 seconds. A walk that takes the status of the epochs its own flips end (planted above) fails the ``status`` task at step 20, four steps inside the depth, and the ``prove`` task's properties, searched without the induction's invariants to 24 steps over ranges of at most two lines (``smtbmc yices``), fail at step 12 on the status property.

The scope checker carries the same rule at full size (``a_walk_status``). The scope testbench checks an INV_RANGE's status from both sides. Every answer from its acceptance to the last answer of a write it must wait for must count, and nothing worse than the answers from 16 cycles before its acceptance to its completion may. Three directed scope tests pass on both builds. In ``range_after_release_flip`` a write-through of context 6 is answered with ERR after 400 cycles, a release of context 6 flips its counter, and an INV_RANGE accepted 20 cycles later must report link error. In ``range_skips_earlier_failure`` a failure answered before the INV_RANGE is left to the next release, and the INV_RANGE must complete ok. In ``range_counts_later_failure`` a write-through sent 60 cycles after the acceptance is answered with ERR while the INV_RANGE still waits for an older write, and it must count.

Completion status
-----------------

Failures reach the scope engine only as link acknowledgements. Each is charged to a context's counter or to the shared counter, in the epoch that its write was stamped with, and carries timeout, poison or link error. From the interface specification (Scope-operation port, Releases and acquires, Sticky status) we take this rule for the release groups:

* A failure of a context's own counter is owed by every group whose hold on that counter took the flip that ended the write's epoch. That is the context's group, the group of context ALL, or both. When only the range walk took that flip, the failure is owed by the next group of the context or of ALL to complete after the epoch drains.
* A failure of a shared line is owed to every context from the cycle after it passes the engine's input register, until a group of that context or of ALL completes. A group of ALL owes what any context is owed.
* A group reports the worst status it owes, and a group that owes nothing reports ok.
* Every release of a group completes with the group's status and lines. An ACQ and an operation with scope device complete ok with 0 lines.

The shared-line rule is stricter than the specification, which lets a release that completes within 16 cycles of the answer at the link port leave the failure to the next release. The design reports it from the second cycle after the answer arrives at the engine, and the proof holds it to that. A failure drained by both the context's group and the ALL group is reported by both, because each of them waited for it. A context's group that completes after an epoch that only the ALL group drained does not report that failure, because the ALL group does. We read both cases as the specification's "the writes of its context that it drained". A release of the context that did not wait for a failed shared write may complete after the answer and ahead of the release that waits. It then reports the failure and clears it, and the waiting release does not report it again, which the specification allows.

The status tasks pick a failure at its acknowledgement and follow it through its epoch's flip and drain. A group's hold on a counter waits from the cycle after the group's flush point, and the holds waiting at a flip take it, so the harness knows which groups took each flip without reading the group registers. The range walk is not free in these tasks. It starts a hold on every counter at once while idle, its holds flip and drain by the counter's rules, and it ends when all of them have drained, as ``bth_scope_range`` does. With the walk's flip requests and flipped flags free, as in the drain task, the walk could flip a counter without the release hearing of it, and the harness would lose a failure that the design cannot lose. The drain properties are left to the drain task.

``abc pdr`` did not close the two properties with failures, although it proved the counters' invariants and the ok property on the same task. The ok property therefore has a task of its own (``scope_release_status_ok``), and the other two are a bounded proof of 34 steps (``scope_release_status``, ``smtbmc bitwuzla``). Deeper runs can pass the target's limit of 40 minutes on a loaded machine, so the job keeps 34 steps. The cover run (``scope_release_status_cover``) reaches a report of a shared-line failure, of a failure taken by a context group and by an ALL group at step 11, and of a failure that only the range walk drained at step 19. A route that needs more than one pass of a group, such as a failure owed by the next release after a completed one, is proved only as far as it fits in 34 steps, and the checker checks it in simulation.

The slots harness drives the group completion's status and lines freely. Its induction needed two more invariants, which it asserts. A tracked release has taken its group's completion exactly while its slot waits for the bump or is done, and from then on the slot and the completion register hold what it took.

The scope checker carries the same rules at full size for every failure rather than a picked one:

* ``a_status_reports_owed``: a completion reports at least what it owes.
* ``a_status_exact``: a completion reports exactly what it owes, with any number of failures.
* ``a_slot_carries_group_status``: while a slot waits for the bump or is done, it holds ok and 0 lines, or the status and lines of the group completion that ended its active state. Range invalidations are left out.

They hold in the 46 scope unit runs of both builds, which pass in both simulators, and in 53 top-level runs of both builds. Those include ``top_random_link_errors`` on seeds 1 and 2 of both builds and seeds 3, 8, 23, 64 and 84 of the small build, ``top_random_lost_answers``, ``top_random_reset``, the sticky-status and shared-failure cases and the four REL_ACQ order tests.

The three status faults of the table above were run through the ``status`` task under bitwuzla at 34 steps. The sticky status left out fails at step 11 (26 seconds), the shared epoch's status taken as well at step 13 (23 seconds, on the exactness property), and the range walk's drained status left out of the sticky status at step 19 (147 seconds). The three whole-engine faults took 27 to 61 seconds each. No fault was planted for the whole-engine order rule, because its first reachable case lies past the depth. The checker also fails on two of the status faults, run in the scope unit tests on a copy of the RTL. With the sticky status left out, ``a_status_reports_owed`` fails in each of the three runs tried (``shared_failure`` and ``shared_failure_once`` of the small build, and the random run on seed 1 of the large build). With the drained shared epoch taken as well, all 46 runs were tried, and only ``a_status_exact`` fails, in four of the ten random runs. Every scope directed test passes on that fault. The case that fault gets wrong, a release of the context that did not wait for a failed shared write completing after the write's answer and ahead of the release that drains the write's epoch, is built at the top level by ``top_shared_failure_reported_once`` and its sweep. They were not run against the fault, but it would make the later release complete with link error where they require ok.

Fault found: two marked writes in one cycle
-------------------------------------------

Marked writebacks of two lines can leave one slice and link pair in one cycle, one from the aside head and one from the slice head, one sent and the other discarded. Each fence then takes the status of its own write (microarchitecture note, Requests that wait). With both fences loaded from one value whose failed bit comes from the slice head's write, the aside write's far atomic would take the other write's status, and it would be refused although its own write was acknowledged, or sent although its own write expired unsent (the same route as case A4 of the design review). The link test ``aside_fence_pair`` sweeps a marked write of another line over the cycle in which a marked write expires at the aside head, and it reports a far atomic sent after its failed writeback on a copy with the shared fence value. The checker asserts the rule (``a_two_guards``, ``a_head_fence_own_write``, ``a_aside_fence_own_write``, ``a_head_fence_from_aside``).

The three tasks fail on planted faults in a copy of the RTL. With the shared fence value the fence task fails at step 6 (the aside fence does not hold its write's status). With the slot hit left out of the head's block the order property fails at step 4, and with a discarded aside head not popped a tracked request leaves twice at step 4.

Progress of the aside head
--------------------------

The progress task (``link_aside_progress``) states its fairness as assumptions on the harness's inputs, each within what the interface specification allows:

* The link runs, both channels have credits and trackers, and both discard slots are ready, together at least once in every G + 1 cycles (G is ``CHANNEL_GAP``). G = 0 is the condition of the answer bound in Waiting requests and other lines.
* Every write tracker is answered at most H + 1 cycles after the cycle of its allocation, one answer a cycle (H is ``ANSWER_BOUND``). A timeout still leaves the tracker held until its answer.
* At two slices, an expired aside head yields its discard slot to at most E expired requests of the other slice (E is ``EXPIRED_AHEAD``, 1 at two slices and 0 at one).

The bound has three parts. A write of the aside head's line key was allocated before the head came up, because a slice head of that key, whose line has the same hash, stands aside behind it, so the head waits on its line for at most H + 1 cycles. Once its line is free it stays free, and the head leaves in the first cycle in which its channel is open and it does not yield. Gaps can put that off by at most G cycles. The induction rests on invariants that the harness asserts as well. They are the queue and line-table invariants of the order task, that a live tracker is never older than H, that a live tracker of the head's key is at least as old as the head's wait while no cycle of the wait has yet passed with the line free, and that the cycles waited with the line free are at most the yields times G + 1 plus the current run of closed cycles.

With G = E = 0 the aside head leaves within H + 2 cycles, one cycle after the latest answer. Here H + 1 is counted in the unit, from the cycle a write takes its tracker to the cycle its answer frees it. That is the home agent's H plus the link's path out and back, which this proof does not contain. Each write or far atomic of the line hash ahead of a request therefore costs one turn of at most H + 2 cycles at the aside head, against the H + 16 of the specification's bound. A request of another line hash ahead of it costs one turn too, which the specification takes out by starting the bound when the last of them leaves.

A request that stands aside behind p others leaves within (p + 1) W + 1 cycles of standing aside, where W is the aside head's bound (``link_aside_behind``). The harness follows the second tracked request from the cycle after it stands aside, behind the p rows counted then. The queue shows its next row in the cycle after a pop, except when its only stored row was written in the cycle before. That costs one cycle, and only while the tracked request is that row, just after it stands aside. The induction adds one invariant on the queue (a queue whose head register is empty and that holds stored rows has its next row ready) and one on the tracked request: its wait so far, plus what the aside head may still wait, plus W for each row still ahead of it, plus one while that gap can still come, stays below the bound. Whether it is reached for p of 1 or more was not shown, because a cover at H = 1 and G = E = 0 did not reach p = 1 at the bound within 16 steps.

The tight task (``link_aside_progress_tight``) runs without the invariants and with a bound of 6 cycles in place of 7, and finds the late head at step 11, so the bound of 7 is reached.

A slice offers an expired aside write first, ahead of expired reads at its own slice head, and the harness asserts that an expired aside write is never passed over for its own slice head. Yields therefore come only from the other slice, so E is 0 at one slice and the bound is 7 cycles. With the fill slot allowed to take the slice head first, the progress task fails at step 4 on that assertion, and with the assertion removed the bound of 7 fails at step 11.

The two tight tasks have a weakness. Each is a job that must fail, and the job passes on any failed assertion, not only on the line of its bound. In every run reported here we read the failing line by hand and found the bound, but the job itself does not check which line failed, so a fault that breaks another assertion first would still let it pass.

Aside queue reset
-----------------

The reset task (``link_aside_reset``) lets ``rst_n`` fall in any cycle after the first. Each request carries in ctx[3] an epoch that the harness flips at every reset, and no request on the rd or wr channel or in a discard slot may carry an older one. The harness resets its model of the slice queue head with the link, as the crossbar's queue is reset, because the bridge has one reset. The aside queue's rows have no reset, so after a reset they still hold the requests from before it, and the proof shows that the queue's reset counts and pointers keep every one of them from being shown. The departure properties run in the same task, so each tracked request also leaves exactly once across resets. The cover run (``link_aside_reset_cover``) reaches, at step 9, a reset that falls while a request is aside, followed by a request that stands aside and leaves after it.

``link_aside_reset_rows`` runs the same task at the builds' 32 rows, held in the ``fakeregfile_32x46`` models, for 10 steps only. A search deep enough to fill the queue before a reset does not finish in useful time. In 10 steps only a few requests can stand aside before a reset, so what this adds to the 4-row proof is the register-file model itself, whose rows and read data start with any contents.

Aside queue at two slices
-------------------------

Every line belongs to one slice, so two slices share no line and their requests have no same-line order. The write trackers compare 32-bit line keys (the line hash with line bits 31 to 20). Slice 1's lines set address bits 12 and 32, which cancel in the hash and leave line bits 31 to 20 alone, so each of them shares its key with a line of slice 0, and a write of one slice holds a request of the other at the trackers as it would one of its own line. The slices meet there, on the age order of the line key, on the two channels and on the discard slots. One harness (``formal_link_aside.sv``) builds the link with one slice queue or two. With two it checks the rules between the slices as well as every one-slice property for the requests of either slice. The solver picks the tracked slice in the reset cycle, and only that slice's requests carry the marks. The two-slice tasks run at 2 aside rows per slice, so that a row can wait behind each aside head.

The two-slice harness states the queue, line-table and mark invariants of the one-slice harness for each slice, and the expiry map of the stamps. The round robin needs three more, which the harness asserts as well. A passed-over aside head is still at the head of its queue, and unless it has expired since, the arbiter of its channel gives its slice the priority. Bit 0 of each arbiter's priority mask is clear. An aside head's held age is never past the expired value, and its line slot is live. With these, every two-slice task closes at depth 3 in about a minute.

The trackers' key is checked against the write on the wire, in every task of both sizes, and the issue checker holds the same rule in simulation (``a_write_key``).

The discard order across slices is stated for the slices that offer a request of the slot's class. A slice whose expired write stands aside while its expired read is at the slice head offers the write only, so the fill slot may take a younger read of the other slice in that cycle. The harness checks that the fill slot never takes such a slice.

A write or far atomic waits while the other slice has an older live request of its line key at its aside head or slice head (older by stamp, or of the same stamp and at its head first). The round-robin properties treat such a hold like a block on the line, so the count of passes over a free aside head starts again after it.

The cover run (``link_aside_two_cover``) reaches an aside head of slice 0 held by a write of its line key while slice 1 sends a write, a free aside head passed over by the round robin and taken on its next free cycle, and the two discard slots taking requests of different slices in one cycle. With the marks in slice 1 it reaches a request leaving the aside queue behind an older one of its hash and a far atomic sent behind its acknowledged writeback. It also reaches the fill slot taking a younger read of slice 1 while the older read of slice 0 waits behind its expired aside write, and a write of slice 1, free to send, held for the live aside head of slice 0 (both at step 4).

The link keeps the line key in age order between the slices. The progress task (``link_aside_two_progress``) proves that no write of the aside head's key leaves the other slice for as long as the aside head waits unexpired. It assumes that no live request of the head's key that is as old as it or older stands at the other slice's front in that time. The harness takes stamps as free inputs, so without this the other slice could show any number of older requests of the key, and the head must wait for each of them, which is the order the link keeps. Once the head has expired it needs only its discard slot, and for that time the harness assumes that no write of its key comes from the other slice. E counts expired requests of the other slice that take the discard slot first, and the round robin may pass the head over once (by a write of another line key), so the bound is H + 3 + (E + 2) G + E, 11 cycles. The induction adds to the progress invariants a count of these passes, at most one, and the rule that a passed-over head keeps the arbiter's priority. The tight task (``link_aside_two_progress_tight``) runs without the progress invariants and with a bound of 10 cycles in place of 11. It finds the late head at step 15, so the bound of 11 is reached. Without the assumption on older requests, the bounded search fails at step 4 on the property that no write of the head's key leaves the other slice. By the link's rule, that write is at least as old as the head.

The cover run also reaches an aside head passed over three times (step 8). By the link's rule, every such pass comes from a write of the other slice that is at least as old as the head, which the harness lets in because its stamps are free. We did not read that trace. The issue checker asserts the order between slices in simulation (``a_write_key_order``).

Aside queue checks in simulation
--------------------------------

The checkers carry the same rules in simulation. ``a_aside_free_leaves`` in the link issue checker counts, per slice, the cycles since its last block in which the aside head is free to leave and does not, and allows at most NUM_SLICES - 1 of them. ``a_aside_empty_after_reset`` in the aside checker checks the queue, the line slots and the fences in the first cycle after reset. That no row from before a reset leaves is checked by the existing order checks of the aside checker, whose shadow is emptied by the same reset. The answer bound and the fairness cannot be assumed in simulation, so the bound in cycles is proved only. The 55 link unit tests pass with both assertions on both builds (``make test TEST_REGISTRATIONS=dv/tests/link.mk``). With the write channel planted to go only in cycles without a read, 29 of the 55 fail, every one on ``a_aside_free_leaves``.

Each fault below was planted in a copy of the RTL outside the repository and run as a bounded proof of its harness. The progress runs had the harness's induction invariants switched off (``PROGRESS_INVARIANTS=0``), so that the bound itself fails.

.. list-table::
   :header-rows: 1

   * - planted fault
     - job
     - fails at
   * - an aside read goes only when the slice head cannot be sent
     - ``link_aside``, progress
     - step 11, the aside head waits past 7 cycles
   * - the write channel goes only in cycles without a read
     - ``link_aside``, progress
     - step 4, a free aside write not taken
   * - the aside queue's stored count resets to one
     - ``link_aside``, reset
     - step 3, a row from before the reset sent on rd. With the departure checks on it fails at step 3 too, as a request leaving twice
   * - the line slots' counts reset to one
     - ``link_aside``, reset
     - step 1, a line slot live after reset
   * - the aside queue's stored count resets to one, at 32 rows
     - ``link_aside``, reset_rows
     - step 3, a request leaving twice
   * - the slot hit left out of the head's block
     - ``link_aside_two``, order
     - step 4, the second tracked request leaves twice, and before the first of its hash
   * - a discarded aside head not popped
     - ``link_aside_two``, order
     - step 4, a tracked request leaves twice
   * - an aside read counted as sent whichever slice the read grant took
     - ``link_aside_two``, order
     - step 4, a tracked request leaves twice
   * - the aside fence takes the slice head's status when both leave
     - ``link_aside_two``, fences
     - step 6, the fence behind an aside write does not hold its write's status
   * - the discard slots take the youngest expired request instead of the oldest
     - ``link_aside_two``, rounds
     - step 2, a fill discard while the other slice offers an older one
   * - the fill slot takes a slice whose expired write stands aside
     - ``link_aside_two``, rounds
     - step 4, the fill slot takes the read at the head of a slice whose expired write stands aside
   * - the same fault
     - ``link_aside``, progress, invariants on
     - step 4, an expired aside write passed over for its own slice head
   * - the same fault, with that assertion taken out of the harness
     - ``link_aside``, progress
     - step 11, the aside head waits past 7 cycles
   * - the round robin keeps its priority at the lowest slice
     - ``link_aside_two``, rounds
     - step 5, a passed-over aside head whose arbiter does not turn to its slice
   * - the write tracker takes the hash of slice 0's head whatever it sends
     - ``link_aside_two``, rounds
     - step 2, the tracker's hash is not that of the write on the wire
   * - an aside read goes only when the slice head cannot be sent
     - ``link_aside``, behind
     - step 11, the aside head waits past 7 cycles
   * - the round robin keeps its priority at the lowest slice
     - ``link_aside_two``, progress
     - step 5, a passed-over aside head whose arbiter does not turn to its slice
   * - the write channel goes only in cycles without a read
     - ``link_aside_two``, progress
     - step 5, the same
   * - a write at the slice head is not held for an older request of its line hash in the other slice
     - ``link_aside_two``, progress
     - step 4, a write of the other slice takes the line hash of a live aside head

The two-slice and behind faults were run as bounded searches of their task's harness with every assertion of that task on, the induction invariants included, except that the behind and progress runs had the progress invariants off. Several of them first fail one of the other invariants or a property of another group in the same task, as the last column says.

Nine rows were run on the present harness, in a copy of the RTL under the build folder, with every assertion of the task on and the progress invariants off except where the row says otherwise. They are the rows of the aside read that goes only when the slice head cannot be sent (progress and behind), the discard slots that take the youngest request, the fill slot that takes a slice whose expired write stands aside (three rows), the round robin that keeps its priority at the lowest slice (rounds and progress) and the write that is not held for an older request of its hash. Each took 10 to 50 seconds. The other rows were run on an earlier form of the harness and not again.

Two faults were not caught. With the write slot allowed to take the slice that the fill slot took, neither ``link_aside_two_fences`` nor ``link_aside_two_order`` found anything in 12 steps. By reading, a slice may then give up its aside head and its slice head in one cycle, one in each slot, and both leave correctly, because each fence takes the status of its own write. The rule stays in the RTL, but no proof shows that it is needed. With the aside queue refilling its head only in the cycle after a pop, the behind task at H = 1 and G = E = 0 found nothing in 16 steps, but that run checked the looser bound (p + 1) W + p, which allows one such cycle for each row ahead. Against the present bound it fails only in a trace where the rows ahead and the request itself all wait their whole W, and a run of 18 steps was stopped unfinished.

What is not proved
------------------

- The order table's slot and ID counts are package constants, so it cannot be built small. Its harness issues to four slots and two IDs, but the table's three RAMs keep their full depth with arbitrary contents, and ``abc pdr`` did not finish. The proof is therefore bounded at ten steps, because a run at eleven steps (the job with its depth raised, run by hand) took 143 seconds on the loaded machine. A slot lost after a late case would break the 2-cycle bound only after the tenth step, so the harness also checks directly that an oldest slot which is not listed is on its way to a list. A cover run of the same harness (``port_order_cover``) shows what fits in the ten steps: a successor taken at once (step 6) and after waiting in its register (step 7), a waiting successor sent back to the heads (step 8), a link undone by a successor take in the same cycle (step 7), and a taken slot issued again behind a live slot of its ID (step 6). Longer histories, such as a list of three slots or a slot reused twice, may not fit and are left to simulation. The table's init walk writes its 256 tail rows empty, far past ten steps, so the script cuts the walk's done flag free and the harness takes the walk as done from the first cycle out of reset, with the tail RAM starting with any contents. The walk's own proof (``port_walk``, with the RAMs' read data free because it reads none of their contents) shows that it leaves every other register at its reset value and every tail row empty, so the two proofs together cover the table from reset. The bound checker runs the same properties at full size in the port's unit tests and in every top-level test, except the no-loss check, which reads the link pipeline and is proved only. The checker also allows any slot taken in the previous cycle to remain a live tail, while the proof allows it only for a taken successor.
- The link trackers are proved at their full count, because the count is a package constant, and only for allocation and release. Their ages, timeout engines and tables are not proved, and neither is the age order of the timeout answers. One departure from that order is known by reasoning and is still open. At two slices, when slice 0 has an expired write aside and an expired read at its slice head, a younger expired read of slice 1 can take the fill slot ahead of that read, because slice 0 offers only its write (the two-slice cover run reaches this at step 4). How far this stretches the order of timeout answers was not measured. The link checker asserts the timeout answer bound of 1.25 T + 16 cycles for every timeout answer in every link and top-level test.
- The link's request side is proved at 4 aside rows for one slice and 2 rows per slice for two (the ``ASIDE_ROWS`` parameter of ``bth_link_issue`` is 32 in both builds), so the rows sit in flops. Only the 10-step reset task (``link_aside_reset_rows``) has the register-file model in the proof. Otherwise the 32-row queue's read timing is covered by the ``bth_ram_queue`` proof in the 32x46 model, and the queue at full depth by simulation only, because a harness at 32 rows in the macro models does not close. The order and fence properties are proved by k-induction on invariants that the harness states and asserts: the queue's count is its head plus its stored rows and its pointers agree, every line slot counts exactly its rows and holds their hash, live slots hold distinct hashes, a marked writeback in the rows is followed by its atomic, and the fences hold the status of their writes. The slice queue is modelled by its output register, because its order is proved on its own (``bth_ram_queue``). The write trackers are modelled by their rules with four of them: allocation only when offered free, an answer (any status) only for a live tracker, and one timeout while live, after which the tracker stays live for its late answer. Stamps of new heads and the age tick are free, so expiry may come at any time, and credits, tracker offers and the discard slots' ready are free. Reset is applied in any cycle in the reset tasks and in the first cycle only in the others, and the link reset message is tied off. The progress bounds are proved under the fairness of the progress task at H = 4 and G = 1, with E = 0 at one slice and 1 at two. The bound behind the aside head is proved at one slice only. At two slices the aside head's bound holds only while no live request of its line key as old as it or older waits at the other slice's front (see Aside queue at two slices), and how many such requests the other slice can hold is not bounded by the proof, each costing the head one turn on its line. The path between the wire and the tracker release, which turns the unit's H into the home agent's H, is not in the proof, so the interface specification's answer bound is checked only in simulation, by the top-level tests and the link unit tests. The fence property covers the far atomic that follows a tracked writeback and any far atomic whose predecessor is not a marked writeback. A far atomic behind an untracked marked writeback is covered only through the choice of the tracked pair.
- The FIFOs and queues are proved at 2 bits of data and the depths above. A wider word adds no behaviour, because the data is only stored and moved, but a depth that is not tried (a RAM body split over several macro rows, for example) is covered by simulation only.
- The response crossbar is proved at two slices and two ports, with the response cut to the fields that the properties read (the port, the status, the slice in the slot's low bit and a 2-bit tag above it), because a harness with the whole response does not close. The other fields are only stored and moved with these. The request and fill crossbars and the other units have no formal proof of their own. Their queues and arbiters are instances of the proved ``bth_fifo``, ``bth_ram_queue`` and ``bth_rr_arb`` (the control unit's two queues are ``bth_fifo``, for example), so those parts are covered at the sizes above.
- The scope engine is proved whole only to 16 steps, so its release, drain, order, exactly-once and empty-release rules hold for the whole engine only by the argument that joins the two part proofs at the interface that each harness models (see What is proved). The counters are proved one at a time, with each write stamped with an epoch that its counter showed within the settle time (``FLIP_SETTLE``), which is what the slices guarantee. Both parts run at two contexts, one slice and one link. The builds have 8 and 16 contexts, and the completion pick takes prompt groups first and the oldest first, so an empty release can lose a cycle to every older prompt group that is ready with it, as when empty releases of several contexts wait for one flip of the shared counter. The microarchitecture note (Release) bounds that wait through the acceptance of one operation per cycle, and that argument is not proved. The slots proof keeps the command queue idle, cuts tags to 3 bits and lets at most three operations be in flight, so it uses the three lowest slots only. Range invalidations and commands from the control unit are therefore not in the slots proof, and completions of the two sources are not ordered against each other, because they leave on ports of their own. A release's wait for an older REL_ACQ of its contexts from the other source is checked in simulation only. With three operations in flight the slots proof cannot put more than two older operations of the first rank beside the empty release. With more, older device-scope operations left waiting by a stalled port, or a lead release of another context done in the cycle before, can post first, one per cycle, and that wait is not proved. That an operation completes at all is proved only for the empty release, by its bound, and for the range walk, by its own bound with no write at all. For every other operation the proofs show that it is never lost, so it completes once its group drains, its acquire gets the generation bump and the completion port takes it, and how long that takes depends on the slices and links. The scope checker checks the rules at full size in simulation (``a_complete_after_drain``, ``a_context_order``, ``a_post_order``, ``a_post_after_rel_acq``, ``a_operations_held``, ``a_empty_release_bound``, ``a_one_group_completes``, ``a_flip_after_drain``, ``a_no_late_increment``), and so do the scope unit tests ``empty_latency`` and ``acquire_burst``. ``a_empty_release_bound`` watches, with one watch per context, every release of a clean context accepted from the port while no release of its context or of context ALL is held, and drops a watch when a write of its counters arrives or the completion port stalls. ``a_device_scope_bound`` watches a device-scope operation in the same way.
- The range walk's slices are modelled by the rules it relies on. A slice that shows idle has counted every writeback of the operations it took, and a set operation makes the slice check every way of the set against the range it carries. The slices' own range walk (``bth_slice_tag_inv`` and the revisit queue) has no proof. The counters are free in the main task and rest on their own proof. The walk's bound holds only with no write at all, because a write's answer has no bound at the walk, and its figure of 24 was shown to be the smallest only at two slices. The status of one drained write is searched only to 24 steps (see Range walk). The lines are proved to be the walk's counted writebacks, not the lines the slices actually wrote. The scope checker carries the same rules at full size and is bound in the scope unit tests and the top-level builds (``a_walk_idle``, ``a_walk_quiet_when_idle``, ``a_walk_idle_no_op``, ``a_walk_op_range``, ``a_walk_line_order``, ``a_walk_set_order``, ``a_walk_every_line``, ``a_walk_every_set``, ``a_walk_done_after_drain``, ``a_walk_lines``, ``a_walk_bound`` and ``a_walk_status``, with the handshake check). It checks visits through the walk's order, line operations in address order from the base and set operations in set order in each slice, which implies each line exactly once. Its bound watches only walks that start with every counter empty and see no write.
- Completion status with failures is proved only to 34 steps, and the unbounded proof covers only the ok case. Exactness is proved only while the picked failure is the only one so far. With several failures the proof shows only that each owed one is reported, with its status or a worse one, and ``a_status_exact`` checks exactness in simulation. Two slices and two links are covered by the checker only. The status of INV_RANGE is not in these proofs, and neither is which writes fail or time out, which is the link's part. In the slots proof a release belongs to the group whose completion arrives while its slot is active, and that the slots queue and start releases in the right group rests on the slots job's order and exactly-once properties.
- Line counts are not proved in the release module. The slots proof shows only that a release carries the lines its group reported. The scope unit testbench checks every release's lines against its own record of the passes.
- The MSHR table and the fill engine are proved unbounded at 4 MSHRs only. At the full 128 they are proved to 20 steps from reset (``mshr_bound``, ``make formal-long``), which covers allocation, a fill and its release for the two tracked MSHRs, but not long histories. Neither ``abc pdr`` nor k-induction with the engine's invariants finished within ten minutes on the unbounded form at 128. Every entry of the table has the same logic, and 4 MSHRs leave room for the two tracked ones and two others in any state, but the free-entry encoder over 128 entries and the per-generation counts at their full width are covered only by the bounded proof and by simulation. The proofs hold given the neighbours' rules stated above. The compare-stage proof shows the pin and join rules among them, and the join proof shows that the commit stage appends only to a live MSHR of the appended line. The commit stage's other rules are not proved.
- The join rule is proved at 4 MSHRs. The tag RAM macros are not in the proof, which takes the RAM to return a row in the next cycle as it was before that cycle's write, as the wrapper states. The init walk is not in the proof either, and reset is applied in the first cycle only, so a reset in mid-traffic is checked in simulation only. The job runs on the large build's package, in which the tag carries the slice bit, and the same proof with the small build's package (``BTH_SMALL``, no slice bit) passed when run by hand. The simulation checker ``bth_slice_join_chk`` checks the property and the invariants above at full size in the slice and top-level tests, which bind it (``a_join_own_line``, ``a_frame_holds_line``, ``a_open_alloc_frame``, ``a_append_frame_kept``, ``a_partial_keeps_tag``, ``a_two_step_alloc``, ``a_phase_alloc``, ``a_commit_write_set`` and ``a_phase_tag_written``, with ``a_append_live`` in the MSHR checker).
- The wait of a retry for a free MSHR is proved only to 16 steps from reset, at 4 MSHRs, a queue of 3 entries and starvation after 2 releases (``retry_bound_bound``), because ``abc pdr`` does not close the unbounded form and ``abc bmc3`` slows sharply past 12 steps. The builds have 128 MSHRs, 16 entries and starvation after 64 releases, so the proof reaches only short histories: a followed retry can starve and be owed a few releases within 16 steps, but not a long run of them. The tag pipeline is a model of its stages and outcomes, not the RTL, and the queue holds no entry that waits for the release of its MSHR, so rotation past such entries is not in the proof. The proof is in releases only. In cycles, the arbiter proof (``tag_arb_retry``) bounds a starved head's turn, and the time taken by the entries ahead of it is measured in simulation only. The retry checker checks the release bound with the slice's full sizes in every slice and top-level test. A copy of the RTL with the reservation taken out of the compare stage (``reserve_take_found`` set to the plain free flag, so that any operation may take the MSHR kept for a reserved retry) fails the bounded task at step 12, on the reserved retry that finds no free MSHR. A copy in which a head that starved after an entry behind it takes that entry's kept MSHR fails it at step 15. The same task run to 18 steps passed in about six minutes at a load average near 15.
