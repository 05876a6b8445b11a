=========================
bathurst-ccb interface
=========================

bathurst-ccb sits between a GPU's host-memory traffic and two CPU sockets. GPU requests arrive on AXI4 ports, are served from a host-line cache in one or two slices, and go to the home socket over a credit-based link. The CPUs never snoop the bridge. Instead, a system-scope release writes back exactly the bytes its context dirtied, and a system-scope acquire makes every clean line stale at once. This page gives everything that can be seen at the ports and registers. The microarchitecture is explained in the architecture document.

Everything runs on one clock, ``clk`` (360 MHz target), with one active-low reset, ``rst_n``.

The system and the bridge share the cycle at every port. An input must settle within half a period after the rising edge of ``clk``, and the bridge settles its outputs within the other half, so the system has half a period from its register to a bridge input and from a bridge output to its register. The ports below differ, because a path runs through the bridge from them to an output in the same cycle, or through more logic than half a period allows. Times are in periods after the rising edge.

============================================  ====================  =============================
ports                                         settled by (periods)  left to the system's register
============================================  ====================  =============================
``rst_n`` (see Reset)                         0.1
``link_bth_cmp_valid``, ``link_bth_cmp_msg``  0.3
``gpu_bth_rready``                            0.35
``sop_bth_valid``, ``sop_bth_op``             0.4
``bth_link_rd_*``, ``bth_link_wr_*``          0.55                  0.45
``bth_apb_prdata``, ``bth_apb_pslverr``       0.65                  0.35
============================================  ====================  =============================

As APB allows, ``bth_apb_prdata`` and ``bth_apb_pslverr`` may take two cycles from ``apb_bth_psel``, ``apb_bth_pwrite`` and ``apb_bth_paddr``, which hold from the setup phase through the access phase.

Builds
======

One top module, ``bth_top``, carries both builds. The build is chosen when the design is compiled: defining ``BTH_SMALL`` selects the small build, and the parameters of ``bth_top`` take their defaults from the package ``bth_pkg``.

==============================  =====  =====
parameter                       large  small
==============================  =====  =====
``NUM_PORTS`` (GPU ports)       4      2
``NUM_SLICES`` (256 KiB each)   2      1
``NUM_LINKS`` (one per socket)  2      1
``NUM_CTX`` (release contexts)  16     8
==============================  =====  =====

Each slice holds 512 sets of 8 ways of 64-byte lines. Index widths in every struct are those of the large build in both builds, so a context field is always 4 bits wide.

Top-level ports
===============

Ports that repeat per GPU port or per link are packed arrays with the port or link index outermost (``gpu_bth_awaddr[NUM_PORTS-1:0][47:0]``). Struct-typed ports use the packed structs of ``bth_pkg``, whose field order (most significant first) is given below.

========================  ===  =======================  =================================================================================================
port                      dir  width                    meaning
========================  ===  =======================  =================================================================================================
``clk``                   in   1                        clock
``rst_n``                 in   1                        reset, active low, asserted synchronously to ``clk``
``gpu_bth_aw*``           in   per AXI4                 AW channel: id 8, addr 48, len 8, size 3, burst 2, lock 1, cache 4, prot 3, qos 4, user 10, valid
``bth_gpu_awready``       out  1 per port
``gpu_bth_w*``            in                            W channel: data 256, strb 32, last, valid
``bth_gpu_wready``        out  1 per port
``bth_gpu_b*``            out                           B channel: id 8, resp 2, valid
``gpu_bth_bready``        in   1 per port
``gpu_bth_ar*``           in                            AR channel, as AW
``bth_gpu_arready``       out  1 per port
``bth_gpu_r*``            out                           R channel: id 8, data 256, resp 2, last, valid
``gpu_bth_rready``        in   1 per port
``sop_bth_valid``         in   1                        scope operation
``sop_bth_op``            in   ``scope_op_t``
``bth_sop_ready``         out  1
``bth_sop_cmpl_valid``    out  1                        scope-operation completion
``bth_sop_cmpl``          out  ``cmpl_t``
``sop_bth_cmpl_ready``    in   1
``bth_link_rd_valid``     out  1 per link               outbound read channel
``bth_link_rd_msg``       out  ``link_msg_t`` per link
``bth_link_wr_valid``     out  1 per link               outbound write channel
``bth_link_wr_msg``       out  ``link_msg_t`` per link
``bth_link_hcmp_valid``   out  1 per link               outbound host-completion channel
``bth_link_hcmp_msg``     out  ``link_msg_t`` per link
``link_bth_rd_credit``    in   1 per link               one credit returned per cycle asserted
``link_bth_wr_credit``    in   1 per link
``link_bth_hcmp_credit``  in   1 per link
``link_bth_cmp_valid``    in   1 per link               inbound completion channel
``link_bth_cmp_msg``      in   ``link_msg_t`` per link
``link_bth_hreq_valid``   in   1 per link               inbound host-request channel
``link_bth_hreq_msg``     in   ``link_msg_t`` per link
``bth_link_cmp_credit``   out  1 per link               completion credit returned by the bridge
``bth_link_hreq_credit``  out  1 per link               host-request credit returned by the bridge
``bth_gmem_*``            out                           host-access AXI4 master, 512-bit data, 6-bit IDs, no USER
``gmem_bth_*``            in
``apb_bth_p*``            in                            APB4: psel, penable, pwrite, paddr 12, pwdata 32, pstrb 4, pprot 3
``bth_apb_p*``            out                           pready, prdata 32, pslverr
``bth_irq``               out  1                        interrupt, level, active high
========================  ===  =======================  =================================================================================================

GPU ports
=========

Each GPU port is an AXI4 slave with 8-bit IDs, 48-bit addresses and 256-bit data. Every request carries its context and scope in AxUSER.

AxUSER
------

=====  =========  ===========================================
bits   field      values
=====  =========  ===========================================
[3:0]  context    0 to ``NUM_CTX`` - 1
[5:4]  scope      0 device, 1 system, 2 and 3 reserved
[9:6]  atomic op  AWUSER only, ARUSER must be 0 (table below)
=====  =========  ===========================================

=====  ========  ================================================
code   op        result written to memory (old value returned)
=====  ========  ================================================
0      none      plain write
1      ADD       old + operand
2      SMIN      signed minimum
3      SMAX      signed maximum
4      UMIN      unsigned minimum
5      UMAX      unsigned maximum
6      AND       old & operand
7      OR        old | operand
8      XOR       old ^ operand
9      XCHG      operand
10     CAS       swap value if old equals compare value, else old
11-15  reserved  answered SLVERR
=====  ========  ================================================

Accesses
--------

A device-scope load or store is served in the bridge cache. A store allocates its line without fetching it and marks its bytes dirty. A load returns bytes written by the GPU from the cache, and fetches the line from its home socket when any requested byte is not valid in the cache.

A system-scope load always reads its line once from the home socket, and bytes that the cache holds dirty are merged over the home data before the response. It does not allocate. A system-scope store updates the line if the cache holds it, its bytes stop being dirty, and it is written through to the home socket. Its B is returned once the cache has been updated. Which releases wait for its write-through is given under Releases and acquires.

INCR, WRAP and FIXED bursts of up to 256 beats are accepted, with narrow and unaligned transfers. A burst is cut into 64-byte line requests. Write strobes are gathered into a byte mask per line, and only strobed bytes are written. A line with no strobe set is answered OKAY without reaching a slice. The number of W beats is taken from AWLEN, and WLAST is not checked. Lines of one burst may be served by different slices.

An atomic is an AW with AWLEN 0 and one W beat. The operand sits at the addressed byte lanes. AWSIZE is 2 for a 32-bit and 3 for a 64-bit operand, and the address must be aligned to it. A compare-swap carries twice the operand (AWSIZE 3 for 32-bit, 4 for 64-bit, aligned to the doubled size), with the compare value in the lower half and the swap value in the upper half. The old value returns on R with the AWID, as one beat with RLAST set, at the operand lanes, and a B follows. For a compare-swap the old value sits at the compare value's lanes (the lower half), and the upper half's lanes are undefined.

A device-scope atomic runs in the bridge cache as a store by its context. Its operand bytes become dirty, the line is owned by the context or becomes shared as for a store, and a later release writes the result back. The result may also reach the home socket earlier, through an eviction or a release of another context, even before the atomic's R returns. When the operand bytes are not valid in the cache, the line is fetched and merged first, as for a load, and if that fetch is answered with a link error, poison or timeout the atomic answers SLVERR and is not performed. Atomics to one location are performed one at a time, each on the result of the one before, so every old value returned is either the value before all of them or the result of exactly one other atomic, and no update is lost.

A system-scope atomic first writes back the dirty bytes of its line (of any context, counted for the release of their owner or for the shared lines, as an eviction is), drops the line, and then sends the far atomic, which the link keeps behind that write. If the write is answered with anything but an acknowledgement, times out, or expires before it is sent, the far atomic is not sent and the atomic answers SLVERR. Otherwise the old value is the home socket's. A system-scope atomic to a dirty line marked poisoned is answered SLVERR and nothing is sent, as for a system-scope load of that line.

Exclusive accesses (AxLOCK set) are performed as normal accesses and answered OKAY, never EXOKAY, so an exclusive sequence always reports failure.

Responses
---------

==================================================================================================  ========
condition                                                                                           response
==================================================================================================  ========
line outside the host window (address map registers)                                                DECERR
context at or above ``NUM_CTX``                                                                     SLVERR
scope 2 or 3, ARUSER atomic field not 0, atomic op 11 to 15                                         SLVERR
AxBURST 3                                                                                           SLVERR
AxSIZE above 5, WRAP length not 2, 4, 8 or 16, WRAP address not aligned to the size                 SLVERR
INCR burst crossing a 4 KiB boundary                                                                SLVERR
atomic with AWLEN not 0, wrong AWSIZE, misaligned, burst not INCR                                   SLVERR
atomic whose strobes do not cover exactly the operand                                               SLVERR
load or atomic of a line marked poisoned (at system scope, only while the line is dirty)            SLVERR
load or atomic whose fill is answered with link error, poison or timeout                            SLVERR
system-scope load or atomic answered with error or timeout                                          SLVERR
system-scope atomic whose writeback of dirty bytes fails or times out (the far atomic is not sent)  SLVERR
==================================================================================================  ========

A request that is answered with an error is not performed. The W beats of a refused write are still accepted and dropped. R beats answered with an error carry zero data, and an atomic gets its one R beat even when it is refused. A read burst returns every beat, each with the response of its line. A write burst returns one B with the worst response of its lines (DECERR above SLVERR above OKAY). A write with a reserved atomic op (11 to 15) is no atomic and gets only its B. A request that meets a SLVERR row is answered SLVERR, also outside the host window. A line is marked poisoned from its poisoned fill until it leaves the cache or is fetched again, which a load of the clean line does once an acquire has made it stale.

Ordering
--------

Responses of one ID return in request order, separately for reads and writes. Responses of different IDs may return in any order, so a hit is never held behind a miss of another ID, and read data of different IDs may interleave at line boundaries, and the error beats of a refused burst at any beat. Any mix of the 256 IDs may be outstanding at once, from one ID to a new ID per request, and the only limit on outstanding requests is the response buffer. A read burst returns its beats in address order. An atomic's R beat belongs to the write side, so an ID must not be used by an outstanding atomic and an outstanding read at the same time.

Limits
------

===========================================================  =====================================================================================================
limit                                                        value
===========================================================  =====================================================================================================
line requests outstanding per port (response buffer slots)   128
MSHRs per slice                                              128
hit latency, AR handshake to first R beat                    8 cycles at most, for a hit in an otherwise idle slice (no other lookup, release pass, scrub or fill)
===========================================================  =====================================================================================================

Scope-operation port
====================

Shader fences use a valid/ready port. ``scope_op_t`` is, most significant first:

=====  =====  =================================================
field  width  meaning
=====  =====  =================================================
op     2      0 REL, 1 ACQ, 2 REL_ACQ (3 is refused, see below)
all    1      every context (context field ignored)
ctx    4      context
scope  2      0 device, 1 system
tag    8      returned in the completion
=====  =====  =================================================

A context at or above ``NUM_CTX`` is taken as all contexts. Completions leave on a valid/ready port in any order. ``cmpl_t`` is tag (8), status (2) and lines (16). Each operation gets exactly one completion.

======  ==========  =========================================================
status  name        meaning
======  ==========  =========================================================
0       ok
1       timeout     a write drained by the operation timed out
2       poisoned    a write drained by the operation was answered with poison
3       link error  a write drained by the operation was answered with error
======  ==========  =========================================================

When several apply, the highest status is reported. Lines is the number of masked writes the operation's pass sent (saturating at 65,535). An operation with scope device, or an INV_RANGE sent to this port (op 3), completes at once (within 24 cycles of acceptance, as an empty release) with status ok and 0 lines. The port accepts an operation whenever the release queue has room. Outstanding operations are limited only by that queue.

What a load returns
===================

For each byte of a device-scope load, the bridge returns the value of the latest GPU store or atomic to that byte whose response returned before the load's AR was accepted, or of a later one that overlaps the load in time (accepted before the load's response). A byte that the GPU has not written returns a value that the home socket held at some time between the acceptance of the last system-scope acquire completed before the load, and the load's response. Before any acquire, that window starts at reset. A byte whose latest GPU value has reached its home socket counts from then on as a byte the GPU has not written, with its window starting no earlier than that arrival. A system-scope load returns GPU-written bytes as above, and every other byte as the home socket held it when the bridge's read reached it. Bytes that the load did not request are undefined on R.

These rules hold while the GPU's writes reach their home. A write that is answered with ERR, or times out, may or may not have been applied, and the cache may already have given up the bytes it carried. A load of such a byte may then return the value that the home socket holds, which can be older than the write. The failure itself is reported by a release (see Sticky status).

Releases and acquires
=====================

A system-scope release of context ``c`` (REL) completes once every byte that ``c`` dirtied by a device-scope store or atomic whose response was returned before the release was accepted has reached its home socket and been acknowledged. It also waits for the acknowledgement of every writeback and write-through of ``c`` sent before it was accepted, and of the write-through of every system-scope store of ``c`` whose B was returned before it was accepted, even when that write-through is sent later. A release may also wait for the write-through of a store of ``c`` whose AW was accepted before it and whose B was returned after it, because the bridge counts that write a few cycles after the AW. A line written by two contexts is marked shared and is written back by the next release of any context. Releases of one context complete in the order they were accepted, REL_ACQ included. A REL_ACQ's completion also waits for its acquire, so a later release of its context, whose own work may be done, completes only after the REL_ACQ, also while the acquire waits for the scrub window. That way a failure that the REL_ACQ's release drained is reported before any later release of the context completes. A release of all contexts that waits for a REL_ACQ holds the later releases of every context in the same way, because it may have drained a failure of any of them. The order is kept where completions are posted to their port. The scope-operation port and the command queue's completion queue are read independently, so a completion taken from one can be seen before an older completion that still waits to be taken from the other. Queued releases of one context that have not started are merged into one pass and complete together, each with its own completion. Each of those completions carries the pass's status and lines. A release with ``all`` set covers every context.

The lines a release writes back are found through a snapshot of the groups (eight consecutive sets of a slice) that its contexts stored to, taken when its pass starts rather than when it is accepted. A store marks its group before its response is returned, so the snapshot holds every store that the rule above requires, also for a release that waited behind a running pass. Such a release also writes back the lines its contexts stored to between its acceptance and the start of its pass, and counts them in its lines. A store that arrives while the pass runs is written back by this release if the scan has not yet read the store's group, and otherwise by a later release, the next one of its context at the latest. The pass writes a line, and counts it in its lines, only if the frame still holds the line that the scan read when the pass's flush reaches it. A dirty line that a store miss or a fetch replaces in between leaves as an eviction. Its write is counted for its owner as any eviction is, so the release still waits for it and reports its status, but it is not one of the pass's masked writes and is not counted in the release's lines. A miss takes an unused way of its set first, and otherwise evicts the pseudo-LRU way, clean or dirty.

A system-scope acquire (ACQ) makes every clean line in the cache stale, so that later loads fetch again. Dirty bytes stay valid. A load accepted after the acquire's completion never returns a byte fetched before the acquire was accepted, unless the GPU wrote that byte. REL_ACQ performs its release and then its acquire, and completes after both.

The release of a context with nothing dirty and nothing in flight completes within 24 cycles of acceptance. Nothing dirty means that no byte that the context stored and no shared line is dirty in the cache. In flight are a store or atomic of the context that was accepted at a GPU port and has not yet returned its response, and a write of the context or of a shared line (a writeback, an eviction or a write-through) that has not been acknowledged. A REL_ACQ of the context that has not completed counts as in flight, and so does a release of all contexts accepted after a REL_ACQ of any context that has not completed. An older release of the context, or of all contexts, that has not completed counts as in flight too.

Sticky status
-------------

A write that fails is reported by a later release even if no release was waiting for it. Each context keeps a sticky status per epoch of its counter. A release reports the worst status among the writes of its context that it drained (its own pass, earlier writebacks and write-throughs of its context), and the shared-line failures owed to its context.

A failed write of a shared line is reported once to every context. When its answer reaches the scope engine, the failure is recorded for every context, and the first release of each context to complete after that reports it and clears it. Releases merged into one pass complete in one cycle, so each of them reports it. A release of all contexts counts as a release of each. Only a system-scope REL or REL_ACQ reports and clears it. An operation with scope device completes at once and leaves it for the next system-scope release, and so does an ACQ. The release that waits for the write (because it drains the shared epoch that the write was counted in) always completes after the answer, so the failure is reported by that release, or by an earlier release of its context that completes after the answer, and no later release of its context reports it again. A release that did not wait for the write and completes within 16 cycles of the write's answer at the link port may report the failure or leave it to the next release of its context.

Range invalidation
------------------

INV_RANGE (command queue only) writes back every dirty byte of the range, of any context, and drops every line of the range. Lines is the number of lines it wrote back. A line of the range with a fill in flight is dropped after the fill.

It completes only after three kinds of write have been answered or have timed out: every write of any context that was outstanding when it was accepted, every write of bytes of the range that were dirty at that time, and every writeback of its own walk. It may also wait for writes sent later. Once it completes, no write of bytes that the range held dirty at its acceptance can still reach a home socket.

Its status is the worst among the answers to writes of any context that arrive from its acceptance until the last answer to a write it must wait for, where a timeout counts as an answer with status timeout. Answers that arrive in the 16 cycles before its acceptance, or after that last answer and before its completion, may be counted too. INV_RANGE clears no sticky status, so a failure it reports is also reported by a release (see Sticky status). For example, a write-through of context 6 answered with ERR before the INV_RANGE was accepted is reported only by the next release of context 6, while one answered as the INV_RANGE waits for an older write of context 2 is reported by both.

Link ports
==========

Each link connects the bridge to one CPU socket. The link carries one message per flit per channel per cycle. Every outbound channel is credit based: the bridge sends a message only while it holds a credit of that channel's class, and the socket returns one credit per cycle with ``link_bth_<class>_credit``. The inbound channels use credits granted by the bridge in the same way.

=======  =========  ================================  ====================
channel  direction  messages                          credits
=======  =========  ================================  ====================
rd       out        RD, LRST                          rd (LRST needs none)
wr       out        WR, ATOM                          wr
hcmp     out        HRD_DATA, HWR_ACK, HERR           hcmp
cmp      in         ACK, DATA, ERR, POISON, LRST_ACK  cmp
hreq     in         HRD, HWR                          hreq
=======  =========  ================================  ====================

Message format
--------------

``link_msg_t`` is one flit, 646 bits, most significant field first. Fields a message does not use are zero.

===========  =====  ======================================================================================
field        width  meaning
===========  =====  ======================================================================================
op           4      opcode (table below)
tag          8      tracker tag: bit 7 class (0 read, 1 write), bits 6:0 index; host tag for host messages
line_addr    42     byte address bits 47:6
mask         64     bytes of data that are meant (bit i is byte i)
data         512    byte i in bits 8i+7:8i
poison       1      set when the line it writes is marked poisoned in the cache (WR)
ctx          4      context of the request, for error reports
atom_op      4      atomic op (ATOM), encoded as in AWUSER
atom_wide    1      64-bit operand (ATOM)
atom_offset  6      operand byte offset in the line (ATOM)
===========  =====  ======================================================================================

====  ========  =========  ============================================================================================
code  message   direction  use
====  ========  =========  ============================================================================================
0x1   RD        out        coherent read of a whole line, mask zero, answered by DATA, POISON or ERR
0x2   WR        out        masked write of the bytes in mask, answered by ACK, POISON or ERR
0x3   ATOM      out        far atomic, answered by DATA (old value at the operand bytes) or ERR
0x4   LRST      out        link reset, data[7:0] cmp credits and data[15:8] hreq credits granted
0x5   HRD_DATA  out        host read data, tag of the HRD, mask all ones
0x6   HWR_ACK   out        host write done, tag of the HWR
0x7   HERR      out        host access failed, tag of the host request, data[1:0] the AXI response
0x8   ACK       in         write done
0x9   DATA      in         read data or far-atomic old value
0xA   ERR       in         request failed, nothing returned (a WR may or may not be applied)
0xB   POISON    in         read data that is poisoned, or a write applied to a poisoned line
0xC   LRST_ACK  in         reset done, data[7:0] rd, data[15:8] wr, data[23:16] hcmp credits
0xD   HRD       in         host read of one line of GPU memory (line_addr), host tag
0xE   HWR       in         host write of the masked bytes of one line, host tag
====  ========  =========  ============================================================================================

Tags
----

Each link has 128 read and 128 write trackers. A read uses a read tracker. A write and a far atomic use a write tracker. An answer names the tag of its request, and answers may return in any order. The bridge matches answers by tag alone and ignores their line_addr. The socket may reorder freely. A request for a line waits while a write or far atomic to that line is outstanding on that link, so a write is never passed by a later request. Reads of one line may be outstanding together, and a write or far atomic may be sent while reads of its line are outstanding. The socket may then serve such a read before or after the write, and either order is correct, because the bytes of that write are dirty or newer in the bridge and the fill never overwrites them (the MSHR keep mask). The same-line check compares a 32-bit key of the line address, the 20-bit line hash below with line bits 31 to 20 above it, so a request can also wait behind a write to another line with the same key. For a line address L (bits 41 to 0) the hash is L[19:0] xor L[39:20] xor L[41:40], the last zero-extended. Requests that wait stand aside by hash (Waiting requests and other lines). Two lines whose addresses differ only in bits 31 to 0 never share a key, and L shares its key with L xor (m << 32) xor (m << 12) for any m below 2^8, and with L xor (n << 40) xor n for any n below 4.

Waiting requests and other lines
--------------------------------

Requests that wait for the same-line rule hold up no request of a line that has nothing to wait for, as long as there is room for them aside. Each slice sends its requests for a link through one queue in its own order, and every line belongs to one slice. A request at the front of that queue that must wait stands aside, and so does every later request of the same line hash while a request of that hash stands aside, so a request never passes an older request of its line. Requests of other lines go on past them. Requests aside leave (sent or discarded) in the order they stood aside, at up to one per cycle for each slice and link, so one of them may also wait for an older one of another line.

Per slice and link, at most 32 requests of at most 4 line hashes stand aside. A request of a line hash that has nothing aside stands aside only while no other line hash has more than one request aside, so that it never waits behind a chain of another line. When the request at the front must wait and finds no room (32 requests aside, 4 other line hashes, or another line hash with two or more requests aside), it waits at the front and holds the requests behind it until it is sent or room frees. A request that has expired stands aside like any other if a request of its line hash stands aside, and is discarded from there in its turn.

A system-scope atomic to a dirty line sends its writeback ahead of its far atomic (see Where requests meet). The far atomic is refused, never sent and answered SLVERR, exactly when that writeback is answered with anything but ACK, times out, or expires before it is sent, wherever either of them waits. The refusal belongs to that one far atomic. A later far atomic of the same line, or of another line with the same hash, is sent as usual.

The bound below can be checked at the ports. H is the largest number of cycles the home agent takes from a request's arrival to the departure of its answer. A system-scope load, or a system-scope atomic, is answered on R within 32 + j (H + 16) + n cycles of its start, which is its AR or AW handshake. Here j counts the request itself and the writes and far atomics of its line hash on its link that are outstanding at the start or wait ahead of it in its slice and link's queue or aside, its own writeback included. It also counts those of its line hash that wait at the start in the other slice's queue or aside for the same link and entered that queue before the request, or at most T/16 cycles after it. The link keeps a write or far atomic off the wire while the other slice has an older request of its line key waiting, so those of them with its key can go first. n counts the messages sent on the rd and wr channels of that link from the start to its own message. For a line hash with nothing outstanding and nothing waiting, j is 1 and the bound is H + 48 + n (192 + n at H = 144). The bound holds while its slice has a free MSHR and takes no fill other than its own, no release or acquire pass runs, the link has credits and trackers free, no other response is waiting for R on its port and R is ready, and the aside of its slice and link has room as stated above. When requests of other line hashes stand aside ahead of it, its start is instead the cycle in which the last of them leaves the aside, if that is later than its handshake, and j and n are counted from there.

Timeouts
--------

A request is aged from the cycle it enters the link's queue for its slice, whether it is waiting behind older requests of that queue, for the same-line rule at the front of the queue or aside, for a tracker or for a credit, or is on the wire. It expires between T and 1.25 T + 16 cycles after that, where T is the TIMEOUT register. An answer that reaches the link before T has passed always ends its request with its own status, however long its fill then waits in the link. An expired request that was not sent is discarded and answered inside the bridge: a read with SLVERR to the GPU, a write with timeout status to its counter. An expired request on the wire is answered the same way, but its tracker and its same-line entry stay held until the late answer arrives, which is then dropped, with no error report and no poison count. A tracker whose answer never comes stays held until reset.

Timeout answers of reads and far atomics leave as fills, and those of writes as write answers, one of each per cycle, and a timeout fill goes ahead of completion fills waiting in the link. Far atomics and writes both time out on write trackers, which give one timeout answer per cycle between them. To keep requests that expire together inside the bound, a link keeps two counts of the requests it takes into its queues, one of reads and far atomics and one of writes and far atomics, so a far atomic counts in both. Over any run of cycles, neither count may grow by more than the number of cycles plus T/8 - 4. A slice whose request would break either count waits. For example, at T = 64 the allowance is 4, so if one slice offers a far atomic and the other a write in every cycle, the link takes the two together at one per cycle once its first 4 extra requests are in. Error reports leave one per cycle. When two errors arise in one cycle, the second is reported in the next cycle. The order is: an error answer of a completion, a report held from the cycle before, a write tracker's timeout, a read tracker's timeout, the expiry of an unsent read or far atomic, and the expiry of an unsent write. Timeout reports beyond that are merged, so a timeout in a mass expiry does not always get a report of its own, but a completion error is always reported.

Link reset
----------

After reset the bridge holds its outbound credits at zero. Once its cache arrays are initialised, and no earlier than 512 cycles after ``rst_n`` is deasserted, it sends LRST on the rd channel, granting its inbound credits. The socket answers LRST_ACK once it has finished or discarded every message older than the LRST, granting its own credits, and sends it behind every earlier completion on the cmp channel. Completions that arrive before LRST_ACK are dropped and counted in the DROP_COUNT register. The link then runs normally, and the socket may send host requests from the cycle after its LRST_ACK.

The socket must deliver the LRST_ACK of every LRST to the bridge's cmp input at most 512 cycles after that LRST left the bridge. We call this the answer bound. A socket meets it by answering at once and discarding the requests it still holds where finishing them would take longer. The bridge may be reset alone at any time, also while the socket holds an LRST it has not answered, and the socket sees no reset. Because the first LRST after a reset waits out the answer bound, the acknowledgement of any LRST sent before the reset arrives before the new LRST leaves. Until then the bridge drops every LRST_ACK like a completion (counted in DROP_COUNT and reported as error type 5), so an old acknowledgement is never taken for the current one. One that arrives while the bridge is in reset is lost and not counted. For example, if the bridge sends LRST in cycle 1,000 and is reset from cycle 1,001 to cycle 1,003, the answer to that LRST arrives by cycle 1,512, and the new LRST leaves no earlier than cycle 1,516.

LRST carries no sequence number, and the bridge ignores data[31:24] of LRST_ACK. It does not check the bound either: an acknowledgement that comes later than the bound, after a reset of the bridge, would be taken for the new handshake.

Home agent
----------

The socket applies each WR to exactly the bytes of its mask, and each ATOM to its operand bytes. An ATOM carries its operand in data at atom_offset, and a compare-swap carries its compare value there and its swap value in the next four or eight bytes, with mask set over the bytes carried. DATA answers a far atomic with the old value at atom_offset, the operand's size, and its mask covers those bytes. The bridge returns those bytes on R as described for atomics on the GPU ports. It may answer any request with ERR, and read requests with POISON. The bridge always accepts a completion: it grants completion credits for its whole input buffer and returns each as the buffer drains. LRST_ACK uses no completion credit, and a completion dropped before it returns none.

A completion whose tag names a free tracker is dropped, reported as error type 4, and its credit is returned. A completion of the wrong kind for its tracker (an ACK for a read, say) ends that request with link-error status, and is reported as an error answer (type 1).

Host-access master
==================

CPU reads and writes of GPU memory arrive as HRD and HWR messages and leave on one 512-bit AXI4 master. Every message is one transfer of one whole line: a single beat with AxLEN 0, AxSIZE 6 (64 bytes), AxBURST INCR, the line address in AxADDR with bits 5:0 zero, AxCACHE 0b0010, and AxLOCK, AxPROT and AxQOS zero. An HWR writes the bytes of its mask (WSTRB is the mask, WLAST is set), and an HRD reads the whole line. An HWR with an empty mask still goes out, as a write with WSTRB zero, and is answered HWR_ACK or HERR like any other. Each link buffers 32 host requests, and that is the hreq grant in its LRST. Messages of other opcodes on the hreq channel are dropped.

==========================  ===============================================================
rule                        value
==========================  ===============================================================
transactions outstanding    64 at most, reads and writes together
write IDs                   AWID 0 for every write, so writes complete in order
read IDs                    1 to 63, a read's ID is not reused until its answer has left
throughput                  one read and one write per cycle while the master never stalls
==========================  ===============================================================

The master reaches that throughput only while the links offer it a read and a write in every cycle. A link carries one host request per cycle, so on the small build, with one link, the master takes one read or one write per cycle.

Each request is answered exactly once, on the hcmp channel of the link it came from, under that channel's credits:

==========  ========================================  ===================================================
request     AXI answer                                message
==========  ========================================  ===================================================
HRD         R with OKAY or EXOKAY                     HRD_DATA, tag of the HRD, mask all ones, line data
HWR         B with OKAY or EXOKAY                     HWR_ACK, tag of the HWR
HRD or HWR  SLVERR or DECERR                          HERR, tag of the request, data[1:0] the AXI response
==========  ========================================  ===================================================

Fields that a message does not name are zero, so HERR carries 2 for SLVERR and 3 for DECERR in data[1:0]. Answers of different requests may leave in any order, also within one link.

The HWRs of one link reach AW and W in the order they arrived on that link, and writes of the two links are interleaved in a free order. Because every write uses AWID 0, the memory performs and answers them in that order.

A read of a line waits until every write to that line that arrived earlier on the same link has its B, and is sent on AR only then, so it returns the written bytes. Other reads pass writes. The check compares the 20-bit line hash of the Tags section, so a read can also wait behind a write to another line of the same hash. A write may pass an earlier read of its line, so a host that needs the old value waits for HRD_DATA before it writes. Requests from different links are ordered only by the rules above. They meet in a free order otherwise.

A B with a BID other than 0, or with no write outstanding, and an R whose RID has no read outstanding, are taken and dropped. Each is reported as error type 6 (a stray answer on the host-access master), with status link error and no context or line. The unit takes no B or R and grants no hreq credit while it is in reset. R and B may be held off while the answer before them waits for an hcmp credit. The memory behind the master must be reset together with ``rst_n``, because an R or B from before a reset would otherwise be taken for a new transaction that reuses its ID.

Registers
=========

The register port is APB4 with a 12-bit address and 32-bit data. Once the control unit is out of reset, ``bth_apb_pready`` is high in every cycle, so every access completes in its first access phase without wait states. The access takes effect in that cycle: a write changes its register at the end of it, and a read returns the value the register holds during it. PPROT is ignored, so every access is served whatever its protection attributes.

PSTRB selects the bytes that a write changes. In a RW register a byte lane whose strobe is clear keeps its bits, and in a W1C register it clears nothing. A write to CMD_DOORBELL pushes the staged command whatever its strobes. An access to an unlisted address, a write to a RO register and a read of CMD_DOORBELL are ignored, read 0 and answer PSLVERR. Bits that the table does not list read 0 and ignore writes. The register header ``bth_regs.h`` lists the same map for software, with the reset value of every register.

======  ==============  ====  ==========  ===================================================================================================================================
offset  name            type  reset       contents
======  ==============  ====  ==========  ===================================================================================================================================
0x000   ID              RO    see below   [7:0] 0x02 version, [11:8] ports, [15:12] slices, [19:16] links, [24:20] contexts
0x004   STATUS          RO    0x00400000  [0] init done, [2:1] link up per link, [8] command queue full, [22:16] command queue free entries, [30:24] completion queue entries
0x010   CMD_OP          RW    0x00000000  [1:0] op, [4] all, [11:8] ctx, [16] scope (1 system), [31:24] tag
0x014   CMD_BASE_LO     RW    0x00000000  [31:6] base address bits 31:6
0x018   CMD_BASE_HI     RW    0x00000000  [15:0] base address bits 47:32
0x01C   CMD_LEN         RW    0x00000000  [31:0] INV_RANGE length in 64-byte lines
0x020   CMD_DOORBELL    WO    0x00000000  any write pushes the command staged in CMD_*
0x030   CMPL_DATA       RO    0x00000000  read pops: [31] valid, [25:24] status, [23:16] tag, [15:0] lines
0x040   HOST_BASE_LO    RW    0x00000000  [31:12] first host page address bits 31:12
0x044   HOST_BASE_HI    RW    0x00000000  [15:0] address bits 47:32
0x048   HOST_LIMIT_LO   RW    0xFFFFF000  [31:12] last host page address bits 31:12
0x04C   HOST_LIMIT_HI   RW    0x0000FFFF  [15:0] address bits 47:32
0x050   MAP_CTRL        RW    0x00000600  [0] split mode, [12:8] interleave line-address bit (6 is bit 12 of the byte address, 4 KiB)
0x054   SPLIT_LO        RW    0x00000000  [31:12] first page of socket 1 in split mode
0x058   SPLIT_HI        RW    0x00000000  [15:0] address bits 47:32
0x060   TIMEOUT         RW    0x00001000  [23:0] link timeout T in cycles (a value below 64 after the strobes are applied is stored as 64)
0x064   SCRUB           RW    0x00000000  [1:0] scrub share of tag-pipeline slots while the scrub is due: 0 one slot in 16, 1 in 8, 2 in 4, 3 in 2
0x080   ERR_STATUS      W1C   0x00000000  [0] error captured, [1] more errors since, [2] command dropped on a full queue
0x084   ERR_INFO        RO    0x00000000  [3:0] type, [4] link, [11:8] ctx, [17:16] status
0x088   ERR_ADDR_LO     RO    0x00000000  [31:6] line address bits 31:6
0x08C   ERR_ADDR_HI     RO    0x00000000  [15:0] address bits 47:32
0x090   POISON_COUNT    RO    0x00000000  poisoned answers received (saturating at 0xFFFFFFFF)
0x094   POISON_ADDR_LO  RO    0x00000000  [31:6] first poisoned line, address bits 31:6
0x098   POISON_ADDR_HI  RO    0x00000000  [15:0] address bits 47:32
0x0A0   DROP_COUNT      RO    0x00000000  [15:0] link 0, [31:16] link 1: completions dropped before LRST_ACK (each saturating)
0x0C0   IRQ_STATUS      W1C   0x00000000  [0] completion queue not empty (level, not cleared by writing), [1] error, [2] poison, [3] command dropped
0x0C4   IRQ_MASK        RW    0x00000000  bit per IRQ_STATUS bit, 1 enables
======  ==============  ====  ==========  ===================================================================================================================================

ID reads 0x01022402 in the large build and 0x00811202 in the small one. STATUS reads 0x00400000 until the slices finish their init walk, except that its command queue fields count the commands rung meanwhile. It then shows init done and each link as it comes up. In the small build the link 1 fields of STATUS and DROP_COUNT read 0.

Configuration
-------------

HOST_*, MAP_CTRL, SPLIT_*, TIMEOUT and SCRUB form the configuration that the ports, links and scope engine read. Each of these registers is a flop that every unit reads directly, so a write reaches every unit in the cycle after its access phase, and all units see the same value in every cycle. Software changes the two kinds at different times:

- TIMEOUT and SCRUB may be written at any time. A new TIMEOUT applies to every request in flight from the link's next age tick, so a request that was waiting when it changed expires between the smaller of the old and new T and 1.25 times the larger plus 16 cycles after it entered the link's queue. A new SCRUB share applies from the next scrub slot.
- HOST_*, MAP_CTRL and SPLIT_* may be changed only while the bridge is quiet: no GPU request outstanding, nothing dirty (after a release of all contexts has completed) and no write unanswered on a link. An acquire must follow before loads rely on the new map, because clean lines fetched from the old home stay valid until then. Note that the two halves of an address are separate writes, so the bridge may act on the half-written value in between.

A write to HOST_*, MAP_CTRL or SPLIT_* under traffic takes effect in the same way, and the bridge keeps working: it never hangs, and every request gets its response, every command and operation its completion. Requests decoded before the change keep their decode. The outcome for the lines that changed home or left the window is then undefined: a write of such a line can reach either socket, and the same-line rule orders it only against requests sent to the same link.

Errors and interrupt
--------------------

Every link reports its error answers, timeouts, completions for free trackers and completions dropped before LRST_ACK, one report per cycle, and the host-access master reports stray answers. The first report is captured: ERR_INFO takes its type, link, context and completion status, ERR_ADDR its line address, and ERR_STATUS bit 0 is set. Later reports set bit 1 and change nothing else, until software clears bit 0. When reports of several sources arrive in one cycle, link 0 is captured ahead of link 1, and link 1 ahead of the host-access master, and bit 1 is set as well. Clearing bit 0 in the cycle a report arrives captures that report. ERR_INFO and ERR_ADDR hold the captured error until the next capture. A report of the host-access master (type 6) has link 0, context 0 and line address 0.

Error types in ERR_INFO: 1 link error answer, 2 poison answer, 3 timeout, 4 completion for a free tracker, 5 completion dropped before LRST_ACK, 6 a B or R on the host-access master for an ID with nothing outstanding. Reports of types 4 and 5 carry status link error, context 0 and line address 0.

Each poisoned answer (type 2) adds one to POISON_COUNT, which stops at 0xFFFFFFFF. POISON_ADDR keeps the line of the first poisoned answer since reset, which is link 0's when two arrive in the first cycle.

IRQ_STATUS bit 0 is high while the completion queue holds a record. Bit 1 is set by every error report, bit 2 by every poisoned answer and bit 3 by every dropped doorbell, and a write of 1 clears each of them. An event in the cycle of the clearing write sets its bit again. ``bth_irq`` is the OR of the IRQ_STATUS bits enabled in IRQ_MASK, driven from flops and the completion queue's count.

Commands
--------

Software stages a command in CMD_OP (and CMD_BASE and CMD_LEN for INV_RANGE) and writes CMD_DOORBELL. The staging registers keep their values, so the same command can be rung again. The queue holds 64 commands. A doorbell written while the queue holds 64 answers PSLVERR, drops the command and sets ERR_STATUS bit 2 and IRQ_STATUS bit 3, so software reads STATUS first when it may run ahead. INV_RANGE takes a line-aligned base and a length in lines, and ignores the context and scope fields. Op 0 to 2 take context or all, and scope, as on the scope-operation port. A command can be rung before the slices finish their init walk, and it starts after it.

Each command posts one completion record to a 64-entry completion queue. Reading CMPL_DATA pops the oldest record, with bit 31 set. A read of an empty queue returns 0. A command leaves the command queue for the release queue only when the completion queue has an entry free for it, counting the entries held for commands already in progress, and it is accepted (in the sense of Releases and acquires) when it leaves. So while software leaves completions unread, at most 64 commands are outstanding or waiting to be read, later commands stay in the command queue, and a command never holds a place in the release queue while waiting to post. Shader fences on the scope-operation port never wait for software reading CMPL_DATA. Completions of the scope-operation port never enter this queue.

Where requests meet
===================

======================================================  ====================================================================================================================================================
case                                                    outcome
======================================================  ====================================================================================================================================================
one line from two ports                                 Requests that overlap in time are applied in a free order. Each line request is applied whole
store and load of one byte, any port                    A load whose AR is accepted after the store's B returns the stored byte
store against a running release flush                   If the store's B returned before the release was accepted, the release writes it. Otherwise it is written by this release or a later one, never lost
load against fill                                       A load that arrives while its line is being fetched waits for the fill and sees every byte stored before its AR was accepted
release against store of another context                A store of context d is not written by a release of c unless the line is shared
acquire against fill                                    A fill in flight at the acquire serves the loads waiting on it, and later loads fetch again
system-scope store over dirty bytes of another context  Counted against the shared counter, so every later release waits for it
system-scope atomic against a dirty line                The dirty bytes are written back first, and the far atomic leaves behind that write
atomics to one location                                 Performed one at a time in a free order, each on the result of the one before
store, atomic and load of one location                  An atomic accepted after a store's B returns works on the stored bytes, and a load accepted after the atomic's B returns sees its result
same ID                                                 R in AR order, B in AW order
reads and writes of one line on a link                  Nothing is sent behind an outstanding write or far atomic to its line. A write may pass outstanding reads
request behind one that waits for its line              A request of another line hash passes it while there is room aside, and one of the same line hash stands aside behind it (see Waiting requests and other lines)
read after write on the host master                     A read waits for the B of an outstanding write to its line
full response buffer or MSHRs                           The port or slice stops accepting requests until an entry frees
full trackers                                           Requests wait in their slice's link queue. Other slices' requests are unaffected
full release queue                                      ``bth_sop_ready`` stays low
full command queue                                      The doorbell answers PSLVERR and the command is dropped
full completion queue                                   Commands stay in the command queue, and shader fences go on
======================================================  ====================================================================================================================================================

Reset
=====

``rst_n`` must be asserted synchronously to ``clk``, from a register clocked by ``clk``, and must settle low within the time that the port timing table gives. Its fall clears every control flop asynchronously, and before the next rising edge every valid and ready output settles, while messages and read data may still change. The link's valids fall through a single gate, so the socket never takes a message made partly before and partly after the reset, and ``bth_apb_pready`` falls, so an APB access in that cycle waits. The outputs of the host-access master are not settled then, because the memory behind it is reset together with ``rst_n``. Its rise may come at any time, because it is released to the logic through a two-flop synchronizer. Reset discards the cache contents, dirty bytes included, and every queue, tracker, MSHR, counter and sticky status. A release or command in flight at reset never completes, and its completion is never posted.

Reset returns every register to its reset value and empties the command and completion queues. The captured error, the counters and the interrupt status are cleared, and ``bth_irq`` is low. ``bth_apb_pready`` is low from ``rst_n`` falling until the third rising edge of ``clk`` after ``rst_n`` rises (the two synchronizer edges and one more), so an access in that time waits, and nothing is written or popped. From that edge on ``bth_apb_pready`` is high, and an access whose access phase falls in the first cycle is served like any other. The registers can be read and written during the slices' init walk.

After reset is released the slices clear their tag arrays, leaf bitmaps and owner planes, which takes 512 cycles. Until that is done no GPU port raises a ready, the scope-operation port is not ready, and no credit is granted to a link. Each link then runs its reset handshake. The first AXI transfer can be accepted in the cycle ready first rises, and must be served like any other.

Limits
======

==================================  =============================================================================================
limit                               value
==================================  =============================================================================================
release contexts                    16 (large), 8 (small)
GPU ports, ID width, address width  4 or 2, 8, 48
burst length                        256 beats
response buffer slots per port      128
MSHRs per slice                     128
trackers per link                   128 read, 128 write
same-line key, line hash            32 bits, 20 bits
slice-to-link queue per pair        32 requests
command queue, completion queue     64, 64
host-access outstanding             64
hit latency, AR to first R          8 cycles, for a hit in an otherwise idle slice (no other lookup, release pass, scrub or fill)
empty release                       24 cycles
init walk                           512 cycles
generation                          4 bits
==================================  =============================================================================================
