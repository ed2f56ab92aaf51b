=========================
porthole-tlb architecture
=========================

1. Block
========

One ``pt_top`` serves one cluster of ``NUM_HARTS`` harts (16 in the product,
4 for layout). Each hart has an ITLB, a DTLB, an L2 TLB slice and a shootdown
agent. One page-table walker with its walk caches, one AXI5 manager, one
shootdown initiator and distributor and one APB4 register block are shared by
the cluster. Everything runs on ``clk_i``. The asynchronous resets ``rst_ni`` and
``cold_rst_ni`` are combined and released through a two-stage synchronizer
(``pt_reset_sync``), and every unit is reset by its output. Only the link
generation of section 15.4 is reset by the cold reset alone.

The build is chosen by the define ``PT_NATIVE``, which sets the package
parameter ``HYP`` in ``pt_cfg_pkg``. The file lists ``rtl/pt_hyp.f`` and
``rtl/pt_native.f`` select the build. Section 14 lists what differs.

The following table lists the units.

=============  ===========  ==================================================
Unit           Instances    Function
=============  ===========  ==================================================
pt_l1tlb       2 per hart   Fully associative ITLB (32) and DTLB (48)
pt_l2tlb       1 per hart   2,304-entry slice in RAM macros, 8 MSHRs
pt_sd_agent    1 per hart   Quiesce window, purge, walk epoch, ack, offline
pt_walker      1            8 concurrent walks, checks, A/D, purge port
pt_pwc         1            Non-leaf walk caches, inside the walker
pt_axi         1            AXI5 manager, read credits, write budget
pt_sd_init     1            Command pages, 32-slot table, payload fetch
pt_sd_dist     1            Dispatch, ack collection, status writes
pt_regs        1            APB4 registers, error log, counters, interrupt
pt_xc          1            Inter-cluster links, trackers, remote contexts
=============  ===========  ==================================================

Storage is held in flops except for the arrays in the following table, which
are placed through the single-port wrapper ``pt_ram_1rw``. The wrapper reads
in one cycle and has no write mask, so a read and a write of one RAM never
share a cycle. With ``PT_ASAP7_MACROS`` defined it gangs ASAP7 fakeram macros
across the width. Otherwise it is a behavioral model.

==================  ==========  ==========  ====================================
Array               Instances   Words x     Macros per instance
                                bits
==================  ==========  ==========  ====================================
L2 4 KiB way        8 per hart  256 x 125   One 256 x 128
L2 superpage way    4 per hart  64 x 125    Five 64 x 28
Payload RAM         1           256 x 128   One 256 x 128
Status RAM          1           256 x 32    One 256 x 32
Remote action RAM   1           256 x 98    One 256 x 128
==================  ==========  ==========  ====================================

The L2 RAM word is 110 bits wide in the NATIVE build and uses the same
macros, so both builds place 28 L2 macros per hart.
The remote action RAM holds decoded actions, 85 bits wide in the NATIVE
build, and uses only its lower 128 words.

2. Unit interfaces
==================

The types named here are defined in ``pt_pkg``. Every valid/ready pair
transfers when both are high. A valid stays high, with its payload stable,
until ready. Ports named ``*_valid`` without a ready are single-cycle pulses
that the receiver must accept.

2.1 L1 TLB to L2 slice
----------------------

A miss request (``pt_miss_req_t``) carries the miss entry number, VA[63:12],
the access type, privilege, HLVX, the must-walk flag and the walk context
(``pt_wctx_t``) sampled when the first request of the miss was accepted.
The slice answers every miss request exactly once with a ``pt_fill_t`` pulse
whose ``id`` holds the miss entry number:

``RES_LEAF``
  ``entry`` holds the translation. Unless the miss entry is stale, the L1
  writes it (in place if an entry already holds the page), answers the
  request that made the miss at once, and replays every other waiter. A
  replayed waiter checks its own access against the entry. When the
  requester's own check needs a walk (a store to a clean page, or a guest
  access whose G-stage permission is missing), the requester and every
  waiter of the same walk are marked and replayed as must-walk misses,
  whether or not the entry was written. An entry that is not written (its
  context is gone, or a purge meets it) would otherwise send a plain miss
  back to the same leaf in the L2 again and again.

``RES_FAULT``
  ``fault`` holds the fault kind, the whole 64-bit guest physical address and
  the implicit flag. When ``fault.dep`` is clear every waiter takes the
  fault. When it is set only waiters with the same access type, privilege,
  HLVX and permission context take it, and the others are replayed. Each
  waiter builds its own cause from the fault kind and its access type,
  ``tval`` from its own VA, and ``tval2`` from ``fault.gpa``
  (``{gpa[63:12], va[11:0]} >> 2`` unless the fault is implicit, in
  which case ``gpa >> 2``, and zero for non-guest faults).

``RES_RETRY``
  The miss entry keeps its waiters, counts the answer like a stale mark, and
  asks again once ``hold_i`` is low.

A stale miss entry treats any answer as ``RES_RETRY``. A miss with the must-walk flag and a miss without it never
share a miss entry, and must-walk misses share one only with the same access
type.

2.2 L2 slice to walker
----------------------

A walk request (``pt_walk_req_t``) carries the MSHR number, the slice's epoch
count of the cycle in which the request was formed, VA[63:12], the access
type, privilege, HLVX and walk context. The request uses valid/ready. The
slice drives ``walk_valid_o`` and ``walk_o`` from flops, and the walker drives
``walk_ready_o`` from a flop of its skid buffer for that hart (section 6.4),
so ready can be high for several harts at once and each slice can pass one
request per cycle while the walker drains its buffer. A request still waiting
at the slice's output when the slice bumps its epoch keeps its old count.

The walker answers every accepted walk exactly once with a ``pt_fill_t``
whose ``id`` is the MSHR number. The result is registered once before it
fans out to the slices, goes to one hart per cycle and has no ready. The
walker holds ``WALK_RSP_BUF`` (2) credits per hart after reset, sends a
result only against a credit, and regains a credit for each pulse of
``walk_rsp_credit_i``. The slice takes every result into its result buffer
(section 5.3) and pulses ``walk_rsp_credit_o`` each time an entry leaves the
buffer or a result passes the empty buffer in its arrival cycle. A slice
that holds back its results, for example during a purge sweep, therefore
stops only its own results and never the walker.

The following table lists the signals between each slice and the walker and
the register stage that each crosses in ``pt_top``.

============================  ================  =====================  =======================
Signal                        Direction         Width                  Stage in ``pt_top``
============================  ================  =====================  =======================
``walk_valid``, ``walk_req``  slice to walker   1, ``pt_walk_req_t``   none (slice flops)
``walk_ready``                walker to slice   1                      none (skid buffer flop)
``epoch_o``                   slice to walker   ``EPOCH_W`` (2)        ``walk_epoch_q``
``walk_rsp_valid``            walker to slice   1                      none (walker flops)
``walk_rsp``                  walker to slices  ``pt_fill_t``, shared  none (walker flops)
``walk_rsp_credit_o``         slice to walker   1                      ``walk_rsp_credit_q``
``walk_stale_o``              walker to events  1                      event register
============================  ================  =====================  =======================

The walker answers ``RES_RETRY`` in two cases. A walk that it ended because an
action other than ADDR targeted its hart answers once nothing of it is in
flight. A request whose epoch differs from its slice's count at the walker
(``walk_epoch_i``), or that was held in the skid buffer when that count
changed, is answered without a walk, so it makes no memory read and no walk-
cache lookup or fill. ``walk_stale_o`` of its hart pulses in the cycle its
result is sent, and feeds the WALK_STALE event. The count reaches the walker
two cycles after the bump (the slice's flop and ``walk_epoch_q``), so a
request taken into a slot in those cycles is walked, and the slice judges its
result by the MSHR's window marks (section 5.3).

The slice drops the result of a stale MSHR, and a result that its MSHR's
window marks cover, with no array write. A stale MSHR whose walk was never
sent is not sent at all. It passes down the slice pipeline as a fill that
answers ``RES_RETRY`` at once.

A leaf entry from the walker holds the translation at the size that the
slice and the L1 will cache:

* ``size`` is the smaller of the VS-stage (or single-stage) leaf and the
  G-stage leaf, from 4 KiB to 256 TiB in both builds.
* ``frag`` is set when the single-stage or VS-stage leaf is larger than
  ``size``. The L2 additionally sets it for a leaf larger than 1 GiB that it
  stores as a 1 GiB fragment.
* ``ghash`` is ``pt_ghash`` of the guest physical page number of the entry,
  the XOR of its 4-bit groups from GPA bit 21 upward, so it depends only on
  the entry's 2 MiB guest frame. ``gbig`` is set when the G-stage
  leaf is larger than ``size``, when it is larger than 2 MiB, or when the
  G-stage is Bare. Both are zero for V=0.
* ``perm`` holds the VS-stage (or single-stage) R, W, X, U and D bits and
  ``gperm`` the G-stage R, W, X and D bits (all ones for V=0).
* ``vs_bare`` is set for a V=1 walk whose vsatp is Bare, and such an entry
  has G set and ``perm`` all ones. The L1 and the L2 hit a V=1 entry only
  when ``vs_bare`` equals the request's vsatp being Bare, because a guest can
  switch vsatp between Bare and paged without a fence. The bit is zero for
  V=0 and in the NATIVE build.

2.3 Walker to AXI manager
-------------------------

A walker request (``pt_walk_mem_req_t``) is an 8-byte read of the PTE at
``addr``, or with ``atomic`` set an AtomicCompare of the 8-byte PTE at
``addr`` with ``compare`` and ``swap``. Each slot has at most one request
outstanding. The answer returns the 8 bytes read (the old value for an
AtomicCompare) and ``err`` for a SLVERR or DECERR response.

2.4 Shootdown agent to ITLB, DTLB and L2 slice
----------------------------------------------

The following table lists the signals between an agent and its three arrays.

=================  ===========================================================
Signal             Meaning
=================  ===========================================================
``hold_i``         Accept no new hart request (L1), start no new L2 lookup
                   or walk request (L2). Replays, fills and purges go on.
``epoch_bump_i``   One-cycle pulse that marks every miss entry (L1) whose
                   request has been issued, or every MSHR (L2), stale and
                   counts the mark. An answer in the same cycle is stale too.
                   The L2 clears the mark again at the end of a window of
                   ADDR actions alone (section 5.3).
``flush_i``        One-cycle pulse that clears every valid bit.
``drained_o``      In the L1, stages S1 and S2 are empty. In the L2, no
                   lookup or fill is in S2 to S4 and no answer is pending.
``busy_o``         Some accepted request, miss or MSHR is still outstanding.
``starving_o``     Some miss has been made stale ``STALE_LIMIT`` times, or
                   in the L1 some request has seen ``STALE_LIMIT`` windows
                   open.
``purge_*``        One action (``pt_purge_t``) per transfer.
``purge_done_o``   One bit per agent FIFO tag, pulsed when that action is
                   fully applied. Several bits may pulse in one cycle.
=================  ===========================================================

An action is applied to every entry that it covers (section 3). The L1
compares every entry in parallel over two cycles and is always ready. The
L2 applies actions in three ways:

* ADDR probes min(pages, 256) sets of the 4 KiB array, each probe also
  covering the page 256 above when it is in range, and the sets of the first
  and last 2 MiB and 1 GiB frames. In the cycle after acceptance the valid
  flops of every fragment entry of the action's scope are also cleared.
* GPA, ALL in scope S and ALL with ``every`` are one-cycle clears of the
  valid flops, whatever the GPA range.
* ASID, VMID and ALL in scope VS are applied by a sweep of all 256 sets. The
  sweep keeps rolling while any such action is held, so an action accepted
  during a sweep joins it at the next step and is done 256 steps after its
  own acceptance.

The L2 holds two ADDR actions and four sweep actions. Its ``purge_ready_o``
is low while the place that the offered action needs is taken.

2.5 Dispatch bus
----------------

``pt_sd_dist`` sends at most one ``pt_sd_disp_t`` per cycle with a per-hart
target mask. It sends by credits and has no ready input. It holds one credit
per entry of each agent's action FIFO (``AGENT_FIFO``, 8) and one per entry of
the walker's purge queue (``WALK_PURGE_Q``, 4), and an action is sent only
when the walker and every targeted agent hold one. The first action of a
request also needs credits for the whole request at every target, so the
rest of a request never waits on an agent. Every request with at least one
local target, online or not, is sent to the walker. The actions of one
request are sent back to back, the first marked ``first`` and the last
``last``. The target mask is the local mask without the offline harts,
sampled in the cycle the first action is sent and held for the others.
``dseq`` numbers requests in dispatch order. ``last_dseq_o`` is the ``dseq``
of the last request sent, and the walker's ``purge_done_dseq_o`` is the
``dseq`` of the last request it has fully applied. Both start equal after
reset. Order is compared with ``pt_dseq_le``.

``pt_top`` registers the bus once at the unit boundary. The stage feeds every
agent and the walker's purge queue, so all of them take each action in the
same cycle and in the same order. ``last_dseq_o`` and the ``ONLINE`` mask pass
a register in step with it, so their timing against the actions is that of
the bus. The following table lists the registers of the stage.

======================  =========================================================
Register                Contents
======================  =========================================================
``disp_stage_valid``    An action was sent in the previous cycle
``disp_stage``          The action, ``pt_sd_disp_t``
``disp_stage_targets``  Its target mask
``last_dseq_stage``     ``last_dseq_o`` of the previous cycle
``online_stage``        The ``ONLINE`` mask, set to all ones by reset
======================  =========================================================

The purge queue is a ``pt_fifo`` of ``WALK_PURGE_Q`` entries in front of the
walker's purge port. It is popped when the walker takes its head. The walker
takes one action per cycle. Its ready drops for at least one cycle after the
last action of each request, and for longer while a memory request of a walk
that the request ended is still held on the AXI port. The events
``SD_ACTION`` and ``SD_REQUEST`` count at the stage.

2.6 Agent to distributor
------------------------

An agent sends one ack pulse (``pt_sd_ack_t``) per request it was targeted
by, in dispatch order, with ``skipped`` set when the hart was offline or went
offline before applying the request. ``disp_credit_o`` pulses from a flop
once for every action the agent has taken, when its entry retires or, for an
action merged while the hart goes offline, at once. ``offline_o`` is the
effective offline state used by dispatch. It rises the cycle after the
flush, which the agent issues once no window is open and none of the three
arrays is busy, and it falls when the hart is taken back as a target.

On their way back the acks, the credits and the walker's done number pass
one register in ``pt_top``, and the purge queue's credit is registered from
its pop. The agents read the same done register as the distributor, so both
see the walker's progress in the same cycle. The following table gives the
cycles from the event to the cycle in which its signal reaches the input of
the other side. The distributor registers acks and the done number once more
before it matches them.

========================  ======  ==============================================
Signal                    Cycles  Path
========================  ======  ==============================================
Action to agents, walker  1       Dispatch stage
Agent credit              2       Agent flop from the retire, stage
Walker credit             1       Register from the purge queue's pop
Ack                       1       Stage (the ack leaves the agent from a flop)
Walker done number        1       Stage
========================  ======  ==============================================

3. Coverage of an action
========================

An entry is covered by an action when all the conditions of its row hold.
An entry whose ``frag`` flag is set is treated as covering its whole original
page, so every ADDR action of its scope covers it (an allowed overpurge). A
V=1 entry is covered by a GPA action when ``gbig`` is set or its ``ghash``
equals the hash of a 2 MiB frame that the range overlaps (an allowed
overpurge for hash aliases). A GPA action therefore removes a 4 KiB entry
under a 2 MiB G-stage leaf whatever its range, as the interface specification
requires of every entry whose G-stage page is larger than the entry. A 1 GiB
entry is removed by every GPA action too, because its hash names only one
2 MiB frame of it. Only 4 KiB and 2 MiB entries of their own G-stage size are
matched by hash. Every page compare uses the whole tag, VA[58:12] in the
HYP build and VA[56:12] in the NATIVE build, whatever the mode that filled
the entry, because an action carries no mode. The address bits of an action
above the tag take no part in the page compares or in the hashes, and page
arithmetic wraps at the width of the tag. The following table gives the
rules for the L1 and for the L2 probes and sweeps.

=======  ====================================================================
Kind     Covered entries
=======  ====================================================================
ADDR     V=0 entries in scope S, or V=1 entries of the VMID in scope VS,
         whose page overlaps [vpn, vpn + pages). With ``use_asid``, global
         entries and entries of another ASID are kept.
ASID     Entries of the scope as for ADDR that are not global and have the
         action's ASID
GPA      V=1 entries of the action's VMID (every VMID with ``every``) as
         stated above
VMID     Every V=1 entry of the VMID
ALL      Every entry with ``every``, else every entry of the scope as for
         ADDR
=======  ====================================================================

The one-cycle clears of the L2 read only the flops beside each entry (valid,
V, G, ``frag``, ``gbig`` and ``ghash``), which hold no VMID or ASID. The
fragment clear of an ADDR action therefore removes fragment entries of its
scope for every VMID and ASID, keeping only global entries when ``use_asid``
is set, and the GPA clear removes matching V=1 entries of every VMID. Both
are overpurges of whole entries.

The walk caches are purged by the walker in the cycle the action reaches its
purge port, with the coverage given in the interface specification, section
8.2.

4. L1 TLB
=========

4.1 Pipeline
------------

Each TLB looks up one request per cycle in two stages and registers its
response. The following table lists the stages.

=======  =====================================================================
Stage    Work
=======  =====================================================================
S1       Take a replay from the replay register, else a new request (ready
         is low during a replay or a hold). Build the walk context from the
         hart's CSRs. Compare the VPN, V, ``vs_bare``, ASID and VMID of
         every entry, each 9-bit VPN chunk masked by the entry's size, and
         check the VA range. Drop hits on entries cleared in this cycle.
S2       Detect several hits, select the entry, check parity and
         permissions (``pt_l1tlb_check``) and form the physical address.
         Compare the page and context with every miss entry. Answer, or
         send the request to the wait buffer and a miss entry.
Out      Response register, one cycle after S2.
=======  =====================================================================

A hit whose permission check fails with a VS-stage or single-stage fault is
answered as a page fault from the entry, except for a replay whose context
the live view no longer holds, which becomes a must-walk miss because the
entry may be of the live tables. A ``vs_bare`` entry has no VS-stage
checks, so only its G-stage checks apply. A G-stage permission failure, a
G-stage page with D clear on a store, a store to a VS page with D clear
(whatever ADUE holds, because another hart may have set D since the fill),
and a VA out of range are must-walk misses, so the walker makes the fault or
the A/D update against the current page tables.

The tag holds VA[58:12] (``VPN_W`` 47) in the HYP build and VA[56:12] (45)
in the NATIVE build. With V=1 and vsatp Bare the VA is a guest physical
address of up to 59 bits under Sv57x4, so the HYP tag reaches bit 58. The
tag is compared in 9-bit chunks, chunk n holding VA[20+9n:12+9n], and the
HYP tag has a sixth chunk of the two bits VA[58:57]. An entry whose page is
of level n (0 for 4 KiB up to 4 for 256 TiB) compares chunk n and every
chunk above it, so every HYP entry compares VA[58:57]. Address bits above
the tag are not compared. A VA out of range for its modes (interface
specification, section 4.2) never hits in the L1 or in the L2, which make
the same check with ``pt_vpn_in_range``. It decodes Sv57 for the VS-stage
and V=0, and for vsatp Bare the widths of Sv39x4, Sv48x4 and Sv57x4
(GPA[63:41], GPA[63:50] or GPA[63:59] zero).

4.2 Storage, misses and replay
------------------------------

Every part of the L1 is in flops. A TLB holds 32 or 48 entries of
``pt_tlb_entry_t`` with a parity bit and a valid bit each, a tree PLRU, one
pending fill, 4 miss entries, one miss request register, 8 wait-buffer slots
(one per tag), the replay register and the purge compare registers.

A request that S2 cannot answer leaves the pipeline into the wait-buffer slot
of its tag, so S2 never stalls. It joins a miss entry of the same 4 KiB page
whose sampled context uses the same page tables, else takes a free one, else
waits for any miss entry to answer. The following table lists the join rule.

=====================  ========================================================
Field                  Joins when
=====================  ========================================================
VPN                    Equal, VA[63:12]
V                      Equal
``satp`` (V=0)         MODE, ASID and root PPN equal
``vsatp`` (V=1)        MODE, ASID and root PPN equal
``hgatp`` (V=1)        MODE, VMID and root PPN equal
Must-walk              Both clear, or both set with the same access type
Entry mark             Not marked as of an earlier context (section 12.1)
=====================  ========================================================

MODE is decoded as for a lookup (interface specification, section 4.2), so
a vsatp that changes between Bare and a paged mode never joins. SUM, MXR and
ADUE take no part, because a fault that depends on them goes only to waiters
whose flags match the owner's, and every other waiter replays. As in the L2
MSHR, a request of a new context that reuses the ASID or VMID never joins a
miss of the old tables, also in the cycles before the old entry is marked.

The L2 answer goes straight to the owner of the miss entry through a second
permission check, and the owner takes the response register in the cycle
after the fill arrives. Every other waiter becomes ready, or takes the
fault, and replays through S1 oldest first, ahead of new requests. The
oldest ready slot is copied into the replay register, which feeds S1 in the
next cycle, so a waiter replays two cycles after the fill arrives.

4.3 Hazards
-----------

The following table lists the hazards that the L1 resolves.

=================================  ===========================================
Case                               Resolution
=================================  ===========================================
Lookup while a fill is written     The array registers a hit on the pending
                                   fill at the entry the fill takes, masks
                                   the entries it replaces, and S2 adds that
                                   hit to its hit vector
Entry cleared between S1 and S2    S1 registers its hits masked with the
                                   next state of the valid flops
Fill for a page already held       The fill takes the first entry overlapping
                                   it at the larger size, clears the others
Fill behind a fill being written   The overlap bit of the entry being
                                   written comes from a compare of the two
                                   fills
Fill answer while S2 is busy       The S2 request goes to the wait buffer
                                   as ready and replays
Join into an entry answered now    The request replays and finds the fill
Page of a miss of an old context   Roots and modes differ, so the request
                                   takes an entry of its own before the old
                                   entry is marked
Fill while a purge compares        Not written. Only a stale fill can meet it
Miss fill of an earlier context    Answered, not written (section 12.1)
Two hits, or a parity error        Entries cleared and logged, lookup misses
All four miss entries busy         The request waits for any miss answer
=================================  ===========================================

4.4 Purge and timing paths
--------------------------

The purge compare has two stages. The cycle of acceptance registers the
action, the low nine bits of its last page, the next 2 MiB frame, whether
the range crosses into that frame, and the guest hash of its first frame.
The next cycle hashes the last page of a crossing range, compares every entry against the coverage rule and clears the
covered valid bits, and ``purge_done_o`` pulses one cycle later. A range of
at most 512 pages touches at most two 2 MiB frames, which keeps the compare
to the first frame and, for a crossing range, the next one.

The paths to watch are the 48-entry S1 compare, which includes the pending
fill and starts from the replay register rather than the oldest-first pick,
and the S2 chain from the hit register through the entry select and the
permission check to the response register, the miss entry states and the
wait-buffer slot states. The parity of the tag fields, which S2 does not
read, is checked in every entry from its flops beside the select, and only
the fields that the permission check reads follow the select into the
parity tree. S2 forms its outcome twice, once as if the selected entry were
sound and once for a parity error or a second hit, which miss as if nothing
had hit, and the error selects between the two at the last gates of each
state. The S2 hit register holds no hit on an entry that was cleared while
the request was in S1, so no valid flop is on that chain.
The must-walk bit from the check only selects between two miss-entry joins,
one for each value, which are compared in parallel. The join compare runs
from the S2 request register and the miss entry flops, beside the entry
select, and is done long before the must-walk bit arrives. A miss entry
allocated by the request ahead is in its flops by then, so the compare
needs no S1 stage and no bypass.

The L2 answer is checked against the request of each of the 4 miss entries
at once, and the answer's id selects the owner's outcome, so the owner's
fields are not selected ahead of the check. Each wait-buffer slot compares
its access and permission flags with the request of the miss entry it
waits on, from registers, so the answer reaches the slot states through the
check, a 4-way select and the choice of state. The answer data takes the
check of the selected owner to the response register.

The fill's overlap compare is made in the cycle the fill arrives and is
registered beside the pending fill, so the write in the next cycle starts
from flops. The entry written in the arrival cycle is compared with the fill
written there instead, and an entry cleared in between drops out through its
valid bit. The PLRU touch index is encoded from the overlap, the first
invalid entry and the victim apart and selected last. The tree is kept as a
root bit over two halves. The victim of each half is registered from its own
tree and the root selects between them after the registers, so the fill
write enables start from flops while the victim is still that of the tree's
current state. The first overlapping and the first free entry are found by
prefix ORs.
The last page is formed from a 9-bit sum and the next-frame step, with no
full-width add. The two are registered apart, because the compare reads the
next frame only when the sum carries, so the carry never steers the
increment. The last page is hashed after the register, so the hash does not
follow the increment. The removal counts are taken a cycle after
the clear from registered clear vectors, so they reach a counter 6 cycles
after the clear for a hart filter and 7 for the cluster.

The parity, multiple-hit and must-walk outcome drives only the response
valid bit, the miss entry states and the wait-buffer slot states. The
response data register loads whenever S2 holds a request or a fill arrives,
the free miss entry takes the S2 request in every cycle, and the S2 request
loads the fields of its own wait-buffer slot, which is idle while the
request is in the pipeline. None of them is read while it is not valid.
The replay order and the mark of a request that waits for a free miss entry
are updated for every S2 request, answered or not. An answered request
leaves its slot idle, and the owner of a miss entry, the one request
answered from a fill, never holds that mark. A waiting slot loads the fault
field whenever the answer port names its miss entry, valid or not, because
the record is read only in the fault state.

The following table gives the worst slack of ``pt_l1tlb`` synthesized alone
at 1739 ps (ASAP7 slow corner, default layout estimate) with the 47-bit HYP
tag, from the timing report of the netlist and from the layout estimate,
and the worst report slack at the S1 registers (the S2 hit register and the
registered hit on the pending fill). The synthesis spends slack on area
wherever the estimate allows, so the report slack of a path that the
estimate does not find critical can move by about 100 ps from one build to
the next. The purge last-page register is reached from the purge port
through the page sum and the frame increment alone.

=========  =======  ============  ==============  =========  ==========================
Build      Entries  Report slack  Estimate slack  S1 slack   Worst report endpoint
=========  =======  ============  ==============  =========  ==========================
HYP        32       +46 ps        +34 ps          +319 ps    Purge last-page register
HYP        48       +13 ps        +21 ps          +273 ps    Purge last-page register
NATIVE     32       +49 ps        +3 ps           +257 ps    Fill overlap register
NATIVE     48       +18 ps        +7 ps           +295 ps    Purge last-page register
=========  =======  ============  ==============  =========  ==========================

5. L2 TLB slice
===============

5.1 Pipeline
------------

The slice has four stages shared by lookups, fills, purge probes and sweep
steps, one operation per cycle. The following table lists them.

=======  =====================================================================
Stage    Work
=======  =====================================================================
S1       Arbitrate in the order purge step, buffered walk result,
         stale-MSHR retry, the DTLB and ITLB alternately, then a walk result
         arriving in this cycle. Form the set of each array.
S2       Read all 12 way RAMs, each at its own array's set, and select
         the flop fields of every way at the same set. Register the
         compare key, the op flags and the VA range check of the
         request's modes.
S3       Compare tag, V, ``vs_bare``, VMID, ASID and G in all 12 ways
         and check parity. Select the hit, pick the fill's way and build
         the answer and the RAM word. Compare probes and sweeps against
         their actions.
S4       Answer a hit, or allocate or join an MSHR. Write a fill, register
         the PLRU touch, and clear covered, parity-failed or doubly hit
         ways. The touch updates the tree in the next cycle.
Out      One answer register per L1 port, one answer per cycle.
=======  =====================================================================

The 4 KiB array is indexed by VA[19:12]. Superpage ways 0 to 2 hold 2 MiB
entries indexed by VA[26:21], and way 3 holds 1 GiB entries indexed by
VA[35:30]. A 512 GiB or 256 TiB entry, of either stage, is stored in way 3
as the 1 GiB piece that holds the VA, with ``frag`` set. The fill answers the
L1 with the walker's whole leaf, and a later hit in way 3 answers with the
piece.

5.2 Storage and MSHRs
---------------------

Each of the 12 ways is its own RAM (section 1). An entry is split between
its RAM word and flops beside the RAM, so that an invalidation never writes
a RAM and the wider tag still fits one 128-bit macro. The following table
lists the fields of an entry.

==============  ====  ======  =====  ==========================================
Field           HYP   NATIVE  Place  Contents
==============  ====  ======  =====  ==========================================
``tag``         39    37      RAM    VA[58:20] (HYP) or VA[56:20] (NATIVE)
``asid``        16    16      RAM    ASID
``vmid``        14    1       RAM    VMID, unused in the NATIVE build
``vs_bare``     1     1       RAM    Filled with vsatp Bare
``ppn``         44    44      RAM    Host PPN
``perm``        5     5       RAM    R, W, X, U, D of the VS or single stage
``gperm``       4     4       RAM    R, W, X, D of the G-stage
``parity``      2     2       RAM    Parity bits
valid           1     1       flop   Entry valid
V               1     1       flop   Guest entry
G               1     1       flop   Global
``frag``        1     1       flop   Fragment
``gbig``        1     0       flop   Larger G-stage page
``ghash``       4     0       flop   Guest 2 MiB frame hash
==============  ====  ======  =====  ==========================================

The RAM word is 125 bits in the HYP build and 110 bits in the NATIVE build.
Parity bit 0 covers the tag, ASID, VMID, G, V and ``vs_bare``, and bit 1
covers the PPN, ``perm``, ``gperm``, ``frag``, ``gbig`` and ``ghash``. A
fill computes both from its whole entry. S2 selects the flop fields of each
way at its set beside the RAM read, and S3 checks parity over the RAM word
and these flop fields together, so a flipped flop is found like a flipped
RAM bit. Superpage ways store the same word, and a 2 MiB entry compares
VA[58:27] of its tag and a 1 GiB entry VA[58:36] (bit 56 at the top in the
NATIVE build). PLRU state (7 bits per 4 KiB set, 2 bits per 2 MiB set),
8 MSHRs, 4 answer slots per L1 port and the purge engine are flops too.

A lookup that misses, or a must-walk miss, joins a valid, fresh MSHR with the
same page, the same whole walk context and the same must-walk flag (and the
same access type when must-walk), else allocates one. The page and context
are compared with every MSHR in S3 and the match is registered for S4. The
MSHR that S4 allocates in that cycle is compared with the miss in S4
instead. Each MSHR records its waiters as one bit per L1 miss entry of each
port. With 4 miss entries per L1 and 8 MSHRs a lookup reaching S4 always
finds an MSHR, and S1 takes no L1 miss while the MSHRs are full. Walk
requests are sent one at a time, round-robin over the MSHRs, and not while
``hold_i`` is high. The whole request is loaded into a register when it is
formed and held there until the walker takes it. A fill answers every waiter
of its MSHR in S4, through the answer slots.

An MSHR has at most one walk out. It is marked issued when its request is
formed and stays issued, stale or not, until the result of that walk leaves
the result buffer. Only then can it retire or be allocated again. Walks
finish out of order, so the rule is kept per MSHR and not by a count.

5.3 Walk results and epoch count
--------------------------------

The walker sends results without a ready, against credits. Every result
enters a buffer of ``WALK_RSP_BUF`` (2) entries that is bypassed when empty.
The oldest result leaves the buffer when S1 takes it as a fill. In a cycle
without that grant, a result whose MSHR is stale, or that the MSHR's window
marks cover, is dropped without a pipeline slot. A stale MSHR then retires
through S1 as a retry, and any other MSHR asks for its walk again. S4 tests a
fill against the same marks. A credit pulse follows one cycle after each
result leaves, including a result taken in its cycle of arrival. A result held
behind a purge therefore costs the walker one credit of that hart and nothing
else. A result arriving while a lookup or a retry takes S1 is buffered and
goes ahead of the lookups in the next cycle.

The bump marks every valid MSHR stale, shut and open, before the window's
actions reach the slice. Each action that the slice takes is registered
with the sum of its low 12 page bits and its page count, the upper bits of
its last page are incremented by that sum's carry in the next cycle, and one
cycle later it is compared with every open MSHR. The split keeps the 47-bit
sum out of one cycle, where the 16-hart synthesis found it late. An ADDR action in the MSHR's scope, VMID and, with
``use_asid``, ASID gives the smallest page size (4 KiB to 256 TiB) at which
its range overlaps the MSHR's page, comparing the page numbers of the TLB tag.
When the hold has fallen and no action is in these registers, the window of
the MSHR ends. If it held ADDR actions only, the stale mark is cleared unless
the MSHR is already retiring or an earlier window had left it stale. When
an action recorded a size, a result of that MSHR is then dropped if it is a
fault, a retry or a fragment, or if its page is at least the recorded size,
because only such a page can hold a translation that the window covered. Any
other result, and every result of an MSHR that no action overlapped at any
size, is written and answered.
A shut MSHR takes no new waiters until it is freed, since its walk may be
older than the window. A new walk request clears the size mark. The following
table lists the marks of each MSHR.

==================  ==========================================================
Register            Meaning
==================  ==========================================================
``stale_q``         Result dropped and the MSHR retired
``shut_q``          Valid at a bump, takes no new waiter
``open_q``          Window not yet ended, the MSHR stays stale
``whole_q``         An action other than ADDR in the open window
``ranged_q``        An ADDR action compared in the open window
``scoped_q``        Some ADDR action overlapped the MSHR's page
``scope_size_q``    Smallest page size of that overlap
==================  ==========================================================

The epoch count has ``EPOCH_W`` (2) bits. It is reset to zero and
incremented, wrapping, on every ``epoch_bump_i``. A walk request carries the
count of the cycle in which it was formed and keeps it while it waits at the
port, so a request formed before a bump reaches the walker with an older
count than the one the walker holds. The following table lists the slice's
ports for results and the epoch.

=====================  =========  ============================================
Port                   Direction  Function
=====================  =========  ============================================
``walk_rsp_valid_i``   In         Walk result, one cycle, only with a credit
``walk_rsp_i``         In         ``pt_fill_t``, ``id`` is the MSHR number
``walk_rsp_credit_o``  Out        One-cycle pulse from a flop per result that
                                  leaves the buffer
``epoch_o``            Out        Epoch count, from a flop
``walk_o.epoch``       Out        Epoch count when the request was formed
=====================  =========  ============================================

5.4 Hazards
-----------

The following table lists the hazards that the slice resolves.

=================================  ===========================================
Case                               Resolution
=================================  ===========================================
Fill write against an S2 read      S1 issues nothing while a writing fill is
                                   in S3 (one bubble per fill)
Read of the set a fill writes      A lookup whose set matches a writing fill
                                   in S2 waits one cycle in S1, and a purge
                                   step or another fill always waits
Fill for a page already in a set   Written to that way, else the first
                                   invalid way, else the PLRU victim
PLRU touch of the op ahead         A fill in S3 picks its victim from the tree
                                   before the touch of the op one cycle ahead
                                   of it, which is applied a cycle after S4
Stale or covered fill              No write, every waiter gets ``RES_RETRY``
MSHR fill of an earlier context    Answered, not written (section 12.1)
Walker result during a purge       A stale result is dropped at once and its
                                   MSHR retires through S1 as a retry. A
                                   fresh one waits in the result buffer
Two hits, or a parity error        Ways cleared and logged, the lookup walks
S4 clear beside an S2 flop select  S2 selects each way's valid bit and
                                   marks from the flops, then applies this
                                   cycle's S4 write and clears to the
                                   selected bits, so S3 sees the flops as
                                   they are after the edge
Flush in the cycle of a fill       Clears apply after the write
First cycle after reset            S1 issues nothing, purge port not ready
=================================  ===========================================

5.5 Purge engine and timing paths
---------------------------------

``pt_l2tlb_purge`` routes each action as described in section 2.4. An ADDR
action is prepared in the cycle after acceptance, then issues one probe per
grant. The preparation works on the 47-bit page number of the action (45
bits in the NATIVE build), and every sum wraps at that width. The following
table lists what it forms.

====================  ======  ======  =========================================
Value                 HYP     NATIVE  Formed as
====================  ======  ======  =========================================
Last page             47      45      first page + pages - 1
Block tags            3 x 39  3 x 37  VA[58:20] of the first page, plus 1,
                                      plus 2
2 MiB frames          2 x 38  2 x 36  VA[58:21] of the first and last pages
1 GiB frames          2 x 29  2 x 27  VA[58:30] of the first and last pages
====================  ======  ======  =========================================

Probe i reads the 4 KiB set of page first + i and compares the tag of
every way with the block tags of the pages of the range in that set, which
are page first + i and, when it is in range, page first + i + 256. The
superpage probes read the sets of the first and last 2 MiB and 1 GiB
frames and compare with those frames. Two ADDR actions are held, so one is
prepared while the other issues, and they retire in order.

The sweep counter steps through the 256 sets. The superpage sets are read in
the steps where the counter is below 64. A sweep slot counts 256 steps from
the first step after its acceptance and is done when its last step leaves
S4. Probes and sweep steps
alternate when both wait, so an ADDR action never waits behind a whole sweep.
Every action's done bit pulses one cycle after its last step leaves S4, or two
cycles after acceptance for a one-cycle clear.

The path to watch is S3, from the RAM outputs through the 12-way compare and
parity of 125-bit words and their flop fields to the hit select, the victim
pick and the S4 registers. The RAM word of a fill is built from the walker's leaf alone,
which keeps the RAM read out of that path. The compare key (the fill entry's
context or the request's) and one flag per op kind are registered in S2, so
the op kind steers neither the compare nor the answer select in S3. In S1 the
same-set check against a fill in S2 drives the RAM address for lookups only. A purge step waits for
any writing fill in S2, because its set comes from an adder that would
otherwise sit in front of the purge engine's step counter. A result
arriving from the walker never decides an L1 grant, so the walker's wires
reach the slice's RAM address and S2 registers but not the ready outputs.
The MSHR join compare is registered in S3, which keeps it off the MSHR
allocation in S4. The one-cycle GPA clear compares the hash of every entry,
and the S4 set decode fans out to all 256 sets. Neither sits in front of the
S2 set select, because S2 selects the current flops first and repeats the
write and clear of one entry on the selected bits, with the S4 write and
single-set clears matched by comparing the registered S4 and S2 set numbers.
The kind of a one-cycle clear is decoded and both GPA hashes are formed in
the cycle of acceptance, so the clear of every valid flop starts from
registers.

6. Walker and walk caches
=========================

6.1 Slots and step pipeline
---------------------------

Eight walk slots share one step pipeline. One walk is accepted per cycle into
a free slot, round-robin over the harts whose skid buffer holds a request
that is not stale (section 6.4). The following table lists the pipeline.

=======  =====================================================================
Stage    Work
=======  =====================================================================
Entry    Take a memory answer, else the walk that S2 sends round again, else
         a waiting pass (round-robin over slots). A new walk waits as a pass
         from the cycle after its acceptance.
S1       Check the PTE and address of the step (``pt_walker_check``).
         Compare the key against the VS, G and nested caches and mark the
         deepest matches of each.
S2       Read the chosen entry of each cache and decide the next step
         (``pt_walker_step``). Write the slot state back. Fill a walk cache.
         In a walk's first S2, join an equal walk in flight (section 6.5).
Memory   Round-robin over slots with a request pending. A request shown to
         the AXI manager is held until taken.
Result   Round-robin over finished slots, one joined walk chosen in the
         cycle before and stale requests at the head of a skid buffer, among
         harts with a credit. The result is registered before it fans out to
         the slices.
=======  =====================================================================

A slot's phase names what its next pass or memory answer means: the start
(PH_LOOK), the start of a G-stage translation (PH_GLOOK), a VS-stage or
G-stage PTE read (PH_VS_PTE, PH_G_PTE), a VS-stage or G-stage AtomicCompare
(PH_VS_AD, PH_G_AD), or a result waiting for a credit (PH_DONE). A guest
physical address is translated for the next VS table (a fault is then
implicit), for the leaf's guest page, or for a VS-stage A/D update, which is
checked as a store. The VS leaf is checked and updated before its guest page
is translated. A fault found once the VS leaf has passed its checks (in its
A/D update or in a G-stage translation for it) is marked access dependent,
as another access type could have faulted at that leaf first. A failed
AtomicCompare sends the walk back to PH_LOOK.

A VS-stage PTE of a guest walk starts its G-stage translation in the same
step, without a PH_GLOOK pass. In S1 the G-stage cache is compared with the
guest address that the PTE leads to (the leaf's guest page, or the next
table), which is taken from the read data, and S2 checks that address
against the G-stage width. A non-leaf PTE under a Bare G stage, and a leaf
that needs an A/D update, still take the pass.

Levels are numbered from 0, the table of 4 KiB leaves, to 4, the root of
Sv57 and Sv57x4 (``LVL_W`` is 3). A VS-stage or single-stage table of level
n is indexed by VA[20+9n:12+9n], and a G-stage table by GPA[20+9n:12+9n].
The 16 KiB root of an x4 mode takes two more index bits (GPA[40:30],
GPA[49:39] or GPA[58:48]), and its PTE address is the root PPN, with bits
1:0 cleared, with the 11-bit index times 8 ORed in. A slot holds the guest
physical address that it translates in ``GPA_W`` (59) bits. A guest-page
fault reports 64 bits, taken from the request's VA when vsatp is Bare,
because only that address can have bits above 58.

The longest walk is Sv57 over Sv57x4 with nothing in the walk caches. Each
of the five VS-stage tables is found by a G-stage walk of five reads and
then read itself, 30 reads, and the final guest physical address takes five
more, 35 in all. Each read is one memory request of the slot, answered by
one pass of the step pipeline.

A walk makes its checks in the order of the following table, and the first
check that fails gives the fault. Each level runs from the root of its mode
down to the leaf, five levels for Sv57 and Sv57x4. Within one PTE the order
is a read error, then an invalid or reserved PTE (V clear, W without R, bits
63:54 set, a non-leaf PTE with D, A or U set or at level 0), then for a leaf
a misaligned PPN, U clear (G-stage only), the permission and last A and D.

====  =================================================  ====================
Step  Check                                              Fault
====  =================================================  ====================
1     VA range of the VS-stage or single-stage mode, or  Page, or guest-page
      with vsatp Bare the VA against the G-stage width
2     For each VS-stage level: the guest physical        Guest-page, implicit
      address of its PTE against the G-stage width
3     Its G-stage walk, with R (or X with mstatus.MXR)   Access, or
      and A needed at the G-stage leaf                   guest-page, implicit
4     The VS-stage PTE                                   Access, or page
5     At the VS-stage leaf: U with SUM, the access's     Page
      permission, A, and D for a store
6     The A/D update of the VS-stage leaf: G-stage walk  Access, or
      of its address with W and D needed, then the       guest-page, implicit
      AtomicCompare
7     The final guest physical address against the       Guest-page
      G-stage width
8     Its G-stage walk, with the access's permission,    Access, or
      A, and D for a store                               guest-page
====  =================================================  ====================

Where the stage's ADUE bit is set, a clear A, or D for a store, is set by
an AtomicCompare instead of faulting, and for a VS-stage leaf that update is
step 6. A single-stage walk makes steps 1, 4 and 5, and its A/D update is a
plain AtomicCompare. A walk with vsatp Bare makes steps 1 and 8. Steps 2
and 7 cannot fail under Sv57x4, because a guest physical address formed by
the VS-stage is below 2^56.

6.2 Walk caches
---------------

``pt_pwc`` holds three fully associative banks (``pt_pwc_bank``) in flops. The
VS bank (32 entries) maps V, mode, VMID, ASID or G, a VA prefix and its level
to the PPN of the next table, and also serves V=0 walks. The G bank (32
entries) maps mode, VMID and a GPA prefix to the host PPN of the next G-stage
table. The nested bank (16 entries) maps both modes, VMID, ASID or G and a VA
prefix to the guest and host PPN of the next VS table. Every entry also holds
a root tag, the roots of the tables that its walk read, and a lookup matches
only the entries whose tag equals its own, global entries included. Harts that
walk the same tables therefore share entries, and an ASID or VMID that another
hart uses for other tables never matches.

A lookup compares in S1 and registers the matches and the deepest of them. S2
reads the lowest deepest match that is still live, and misses if none is,
rather than fall back to a shallower level. A fill is made in S2 only for a
level that did not hit. It is registered and written in the next cycle into
the first free entry of the partition's mask. A full mask gives up an entry
of the fill's own level or above, round-robin, where it holds one, and else
any of its entries, so the pointers nearest the leaves are not pushed out by
the upper pointers of a cold walk. Each entry also holds its level as a
thermometer code for this test. With 24 random pages of one Sv48 space,
the walk after a single-page shootdown then reads the leaf only. The mask is that of the first valid partition holding the walk's VMID,
else the default, and a V=0 walk always takes the default. It is looked up in
the fill's S2 cycle and registered with the fill, so a fill in S2 when a
partition register changes keeps the old mask. S2 takes the hit levels from
S1's registers rather than decoding each entry's level. An entry written since
the compare does not count as a hit. A fill race can leave two equal entries,
and the lowest index then wins.

The following table lists the key, root tag and data of an entry of each bank.
An entry of level n (1 to 4) holds a non-leaf PTE of a level-n table and
compares its prefix from bit 12+9n upward, so no prefix needs bits below 21.
The VS and nested prefixes end at VA bit 56, because every VS-stage and
single-stage mode takes only addresses sign extended from bit 56 or below. The
G prefix ends at GPA bit 58, the top of Sv57x4. The mode field holds the mode
of the bank's stage, both modes in the nested bank, so a walk never hits an
entry of another mode.

=======  =======  ====================================  ========================  ===========  ===============
Bank     Entries  Key                                   Root tag                  Prefix       Data
=======  =======  ====================================  ========================  ===========  ===============
VS       32       V, VS-stage mode, VMID, ASID, G,      ``satp`` PPN (V=0), or    VA[56:21]    next table PPN
                  level                                 ``vsatp`` PPN with
                                                        ``hgatp`` MODE and PPN
G        32       G-stage mode, VMID, level             ``hgatp`` PPN             GPA[58:21]   host PPN
Nested   16       both modes, VMID, ASID, G, level      ``vsatp`` and ``hgatp``   VA[56:21]    guest and host
                                                        PPN                                    PPN
=======  =======  ====================================  ========================  ===========  ===============

The root tag is taken from the walk's request context, which holds the
registers sampled when the request was made, and never from the hart's live
registers. An ``hgatp`` PPN is held without bits 1:0, which the 16 KiB
alignment of an x4 root leaves out of every table address. A V=0 context has
its G-stage fields clear, so its VS tag holds the ``satp`` PPN alone. In the
HYP build the VS tag is 88 bits, the G tag 42 and the nested tag 86. The
NATIVE build holds the 44-bit ``satp`` PPN alone. A VS entry of a V=1 walk
holds the G stage in its tag because its next table PPN is a guest page, which
another G stage maps to other memory. A purge does not compare the tag and
removes the covered entries whatever roots they hold. A walk whose context is
no longer live still reads no entry (section 12.1), because new tables can sit
at the old roots under a reused ASID or VMID. Partitions are chosen by VMID
alone, and the harts that run one VMID share the entries of its mask.

S1 does not compare the root tag itself, to keep its width off the key path.
Each entry keeps one bit per walk slot, set while its tag equals the tag of
the slot's walk, and a lookup reads the bit of its own slot through the one-
hot S1 select. An entry forms its bits against every slot when it loads a
fill. In the cycle after a slot takes a walk, every other entry forms its bit
of that slot against the tag of the walk's context in the acceptance check
register. The acceptance select and grant therefore reach no tag compare, and
the walk's first S1 comes two cycles after its acceptance at the earliest. A
slot's tag does not change while it holds a walk.

Every free entry loads the fields of a fill along with the chosen one, so the
first-free select drives only the valid and written bits and the wide fields
load on a shallower enable. The extra copies sit in free entries and are never
matched.

The NATIVE build has the VS bank only, with the same prefix. The deepest-hit
select of each bank covers the four non-leaf levels of a five-level mode.

6.3 Purge port and timing paths
-------------------------------

Every action on the purge port clears the covered walk-cache entries (see the
interface specification, section 8.2) in that cycle, withdraws the walk-cache
fill right of every walk in flight and of every request in a skid buffer. An
action other than ADDR also ends every walk of a targeted hart, joined walks
included (section 6.5). An ADDR action removes no walk-cache entry, so its
targets' walks go on and their slices judge the results (section 5.3). A walk
accepted in the same cycle gets no fill right and is ended if an action other
than ADDR targets its hart. A request in a skid buffer is not ended, because
it has read nothing yet. An ended walk issues no new memory request and
answers ``RES_RETRY`` once nothing of it is in the pipeline or at the AXI
port. A result already picked for the result register leaves as it is. A fill
in the cycle of a purge is dropped. A change of a hart's address translation
registers withdraws the fill right of that hart's walks in the same way
(section 12.1). After the last action of a request, ``purge_done_dseq_o``
takes its ``dseq`` in the next cycle, unless a memory request of an ended walk
is still held at the AXI port, which cannot be withdrawn. The port is not
ready until then.

The paths to watch are S1, where the PTE check, the compare of the 80
walk-cache entries and the deepest-level select end in the match registers,
and S2, where the read of the chosen entries feeds the next-step logic, the
slot state write and the fill register. S1 and S2 read the slot state through
one-hot slot registers, and the walk-cache key has its own copy of the S1
select. Each entry of a walk cache compares the key by XOR before its level
mask and finds the deepest match by comparing its own level with the levels
that matched. The victim, result and acceptance arbiters pick by prefix ORs
rather than carry chains. The victim pick of a full mask tests its four
pools side by side (the upper entries past the round-robin pointer, the upper
entries, the mask past the pointer and the mask) and takes the first that is
not empty, so the fill's level reaches the entries' enables through one
AND-OR, one prefix OR and the pool select.
The walker's acceptance check compares the request's context with the hart's
registers of the acceptance cycle. A change in the following cycle is caught
by the context change rule above. The memory port's request goes on to the
AXI AR outputs in the same cycle, and the memory port holds a granted request
in a lock register, so no arbiter feeds a ready combinationally.

The walker's paths are timed in the whole-design reports of the 16-hart
cluster syntheses, whose figures the README gives. Its memory request reaches
the port with the last 20 % of the clock left for the wires to the AXI
manager, so the walker to AXI manager path has no register stage, and a warm
two-stage walk pays no extra cycle for its two PTE reads. The leaf result of a
step is built from the slot state and the read data only, so no walk-cache
output reaches the result registers.

6.4 Skid buffers, stale requests and credits
--------------------------------------------

Each hart has a skid buffer of ``WALK_SKID`` (2) entries (``pt_walk_skid``).
Entries are written in place and read through a pointer, so taking the head
moves no request bits. Ready is registered and stays high while an entry is
free after the current cycle, so a slice passes one request per cycle when
the walker takes one from its buffer in each cycle.

A request is stale when it arrives with an epoch other than its slice's
count at the walker, or when that count changes while it waits. The mark is
registered. The acceptance arbiter sees only the registered marks, and a
grant to a hart whose count changes in that cycle is cancelled for the cycle,
which keeps the epoch input off the request select. A stale request takes no
slot. It enters the result arbiter beside the finished slots, answers
``RES_RETRY`` with its own ``id`` and pulses ``walk_stale_o``. Because the
mark is sticky, a request held across four bumps, which bring the 2-bit
count back to its own value, is still answered stale.

The credit counters sit beside the result register. A hart's finished slots,
its joined walk and its stale head compete for the result register only while
its count is not zero, so a hart without credits holds its own results in
their slots, its join record and its buffer, and other harts go on. The
following table lists the state kept per hart.

==================================  ================  ===================================
Register                            Width             Function
==================================  ================  ===================================
``req_q``, ``valid_q``              2 requests, 2     Buffered requests
``wr_ptr_q``, ``rd_ptr_q``          1, 1              Write and head pointers
``stale_q``                         2                 Stale mark of each entry
``fill_right_q``                    2                 Walk-cache fill right of each entry
``head_valid_q``, ``head_stale_q``  1, 1              Marks of the head, for the arbiters
``epoch_prev_q``                    ``EPOCH_W``       Count of the previous cycle
``ready_q``                         1                 ``walk_ready_o``
``credit_q``                        ``WALK_RSP_BUF``  Credits left, as a thermometer code
==================================  ================  ===================================

6.5 Walk join
-------------

A walk request that equals a walk in flight in another slot takes that
walk's result instead of walking. Two requests are equal when they agree in
every field but ``id`` and ``epoch``: the VPN, ``access``, ``priv_u``,
``hlvx`` and the whole walk context, roots included. The NATIVE build leaves
the G-stage fields out of the compare, because its walks never read them.
Below, the walk that is joined is the lead walk and the request that joins
it is the joiner.

A new walk is compared with every busy slot in the cycle after its
acceptance. It reads its own request back from its slot and its context
from the acceptance check register, so the compare loads neither the
acceptance select nor the walk-cache key of S1. The matches are registered
as the walk's row of ``join_cand_q``, and a slot's column is cleared while
the slot is free, which it is for at least one cycle before each new walk.
The walk joins in its first S2 when a matching slot is a lead walk that is
not ended, not done and still holds its fill right, the hart's join record
is free, and no purge fires in that cycle. The joiner's slot then issues
nothing, fills nothing and is freed in the same cycle, and the record takes
the lead slot and the joiner's ``id``. A walk that does not join becomes a
lead walk (``lead_q``). Only lead walks are joined, so two new walks never
join each other and a record never waits on a slot that leaves by joining.
A walk that waits for a pass can reach its first S2 after a later walk, and
its row may then hold a slot that is not yet a lead walk, which it does not
join.

Each hart has one join record. The following table lists its registers.

==================  =====  =================================================
Register            Width  Function
==================  =====  =================================================
``join_valid_q``    1      The hart waits on a lead walk
``join_pick_q``     8      One-hot lead slot
``join_id_q``       3      MSHR number of the joiner
``join_retry_q``    1      Answer ``RES_RETRY``
==================  =====  =================================================

A joining walk's first step never finishes the walk, because the lead walk
took the same first step and would then be done, and in the NATIVE build a
first step never passes. The join therefore holds back only the memory
request of that step and, in the HYP build, its pass.

A record is ready when its lead slot is done and its hart has a credit. The
joined walks of all harts share one input of the result arbiter. In each cycle
one ready record is chosen round-robin for the next cycle, and its hart, slot
and ``id`` are registered (``join_next_q``, ``join_next_slot_q``,
``join_next_id_q``), so the grant of that input selects the joined result
beside the slot results and no grant reaches a slot select through a record.
The hart chosen for a cycle sits out the next choice, because its record may
leave in that cycle, and a chosen record waits when the hart's own result has
taken its last credit in the meantime. A joined result thus leaves one cycle
after its lead slot is done at the earliest. It carries the joiner's ``id``,
uses the joiner's credit and is ``RES_RETRY`` when the record is marked or the
lead result is. A slot whose own result has left while records still wait on
it stays busy with ``answered_q`` set, and it is freed in the cycle that sends
its last result, own or joined. A walk that nobody joins is freed with its own
result, so the join costs it no cycle.

A purge that ends walks marks the record of every targeted hart, and the
record of every hart that waits on a walk of a targeted hart, whose result
turns to ``RES_RETRY`` one cycle later. An ADDR action marks nothing, and
the joiner's slice judges the result as it would judge a walk of its own. A
context change of the joiner marks nothing either. Its own walk would go on
with the context it was asked with and give the same result, without
walk-cache fills, and the lead walk has the same context. A context change
of the lead hart withdraws the lead walk's fill right, so no later request
joins it, while a record already taken keeps waiting on it for the same
reason.

Each record is a walk in flight of its hart for WALK_CYCLES, beside the skid
buffers, the slots and the result register, so the count of walks in flight
reaches 3N + 9 at N harts.

7. AXI manager
==============

``pt_axi`` takes three sources (walker, payload reads, shootdown writes).
Payload reads, shootdown writes and AtomicCompares each pass through one skid
register, so their readies come from flops. A PTE read is not registered: it
is shown on AR in the cycle the walker presents it, and its ready is ARREADY.
Every ready of the block is also gated with a flop that rises in the first
cycle after reset. AR has one register for payload reads and AW one output
register. Payload reads win the AR channel, and a PTE read is shown only
while the AR register is empty. A PTE read shown without ARREADY keeps the
channel until it is taken. Shootdown writes win the AW register over
AtomicCompares. A PTE read or AtomicCompare uses its walk slot as its ID. W
data enters a 2-deep FIFO when its AW is loaded, so beats follow AW order.
Each shootdown write pushes a tag into a 4-deep FIFO, which is the write
budget, and its B response pops it. RREADY and BREADY are high. A PTE beat
lands in its slot, and a slot answers the walker once its R beat, and its B
for an AtomicCompare, has arrived. A beat answers in the cycle it arrives,
and the walker registers it on entry to S1.

A payload read reserves buffer room for its whole burst when it is taken and
frees it beat by beat as ``pt_sd_init`` drains the buffer, so RREADY never
depends on the consumer. The buffer holds 16 beats. Payload reads use IDs 8
and 9, which are the two reserved read credits. The walker holds one credit
per slot by construction.

8. Shootdown initiator
======================

``pt_sd_init`` serves the command pages for ``pt_regs`` and answers each
access from a register one cycle after taking it. A doorbell that passes its
checks snapshots the page into the lowest free of 32 request slots and pushes
the slot into a fetch queue and a hand-off queue, both 32 deep and in
doorbell order. The fetch queue head becomes a payload read of 1 to 8 beats.
Each beat is written to the payload RAM at slot x 8 + index, and beats wait
while the distributor reads the RAM. When the hand-off queue head is fully
fetched it is loaded into the request register toward ``pt_sd_dist``. The
distributor reads the actions one per cycle, and each is decoded
(``pt_decode_action``) as it leaves the RAM.

Each beat is also decoded to set the malformed flag and log it. A request
whose payload read failed is handed off with a count of one, and its action
is read as ALL with ``every``. Error entries pass through a 2-deep queue, and
beats are not taken while it is full. The slot is freed when the distributor
reports both write responses of the request. When the link is still reading
the request's actions for a REQ at that point (``hold_valid_i``), the slot
number is kept in a register instead, and the slot is freed in the first
cycle without that hold. One register is enough, because the link reads for
one REQ at a time.

9. Distributor
==============

``pt_sd_dist`` takes local requests from ``pt_sd_init`` and remote-origin
requests from the inter-cluster side in turn, one request at a time. A
request with no local target is marked dispatched at hand-off and sends
nothing on the bus. Otherwise its actions are read from the payload RAM one
per cycle, the first in the hand-off cycle, into a 4-deep dispatch queue. A
read is issued only when the queue has room for it, so the queue never pushes
back on the RAM. The bus carries the queue head when its credits are there
(section 2.5).

The credit counts are 4 bits per agent and 3 bits for the walker. Each one
is lowered by an action sent to its owner and raised by a credit pulse, both
in one cycle when they meet. The test for the head compares each target's
count with the request's action count for a first action and with zero for
the others, which is one level of logic ahead of the 16-input AND that
drives the send.

Acks and the walker's done number arrive through the stage in ``pt_top``,
are registered again and then matched against the slot table in the next
cycle, by slot, ``dseq`` and a pending bit. An ack that
matches no waiting target, such as one that comes after a timeout, is
dropped. A request completes when every local target has acked or its timer
has fired, every remote cluster is resolved, and the walker has passed its
``dseq``. The timer is checked by a scan of one slot per cycle through a
three-stage pipeline. The walker term never times out.

Requests ready to complete are picked round-robin into ``pt_sd_dist_cpl``.
The following table lists its states.

=========  ===================================================================
State      Work
=========  ===================================================================
IDLE       Wait for a pick, which also needs room for an error entry
GATHER     Build the local status word and tallies, then read one status
           RAM word per remote cluster with targets
STATUS     Offer the status vector (two beats) at base + 128
RECORD     Offer the completion record (one beat) at base + 160. The next
           request may be picked in the cycle this write is taken
=========  ===================================================================

The status RAM holds one 32-bit word per slot and cluster. Each remote
cluster with targets gets a word at hand-off with every target marked timed
out, and an ACK from the link overwrites it. The same word gives the
targeted harts of a REQ when the link takes it. The request is done on the
second B response, whichever write it is for, and ``pt_sd_init`` frees its
slot unless the link still reads its actions (section 8). The error queue
is 4 deep, with places reserved so that a timeout and a write error can
always be logged. The remote-origin contexts (two per peer cluster, in
``pt_sd_dist_ctx``) collect the acks of remote-origin requests and hand each
finished one to ``pt_xc`` with its status word. Section 15 gives the link side.

The paths to watch are the ack match across 16 agents and 32 slots, which the
ack register splits, the round-robin pick over 32 slots and the per-slot
update logic. The timeout compare is pipelined by the scan, which reads
the dispatch stamp through a one-hot copy of its position. The completion
pick loads the request's remote-cluster mask through the one-hot grant
rather than its index.

10. Shootdown agent
===================

10.1 FIFO and window
--------------------

Each agent holds an 8-entry action FIFO in flops, and the FIFO index is the
tag of an action toward the arrays. The entry at the send pointer is offered
to the ITLB, DTLB and L2 together, and the pointer moves on once all three
have taken it. The offered action is read from the FIFO a cycle ahead into
a register, with a bypass from the dispatch stage for an action written into
the entry that comes next, and the full flag is registered from the next
pointers. A new entry is written whenever the FIFO has room, even for an
action that merges while the hart goes offline, because the merge waits for
the retire of the same cycle and the entry written is not live. An entry
retires when its three done bits are set, and the last action of a request
also waits until the walker has passed the request's ``dseq``. The ack pulses
in the cycle after the last action retires, so each request is acked as soon
as it is applied, whatever else the window holds.

The agent never refuses an action. The distributor holds a credit for each
free entry, so an action always finds room, and an assertion checks it. A
retire and a merged action can fall in one cycle, so the credits owed are
counted (at most ``AGENT_FIFO``) and sent back one per cycle. The following
table lists the window states.

========  ====================================================================
State     Work
========  ====================================================================
IDLE      Wait for an action, with the hart online and no array starving
SETTLE    Hold and the epoch bump reach the arrays, admission starts
DRAIN     Wait until all three arrays report drained
APPLY     Offer the actions. Close when every one is taken and applied and
          the walker has passed the window's last ``dseq``
========  ====================================================================

An idle agent leaves IDLE in the cycle it takes an action. The window admits
newly dispatched actions for ``WINDOW_LIMIT`` (64) cycles and stops on a
request boundary, so a request never spans two windows. The
hold is released only after the walker has finished every request of the
window, so no walk that starts after the release can read a walk-cache entry
that the walker has yet to remove.

10.2 Offline and online
-----------------------

The following table lists the agent's modes.

========  ====================================================================
Mode      Behaviour
========  ====================================================================
ON        Normal operation
GOING     The ``ONLINE`` bit is clear. Actions not yet offered are dropped.
          Wait for no window and no busy array, then pulse ``flush_o``.
          A set ``ONLINE`` bit is seen only in OFF
OFF       ``offline_o`` is high from the cycle after the flush. Hold is high
WAIT      The ``ONLINE`` bit is set. ``offline_o`` falls. Hold stays high
SNAP      ``last_dseq_i`` is sampled. Hold stays high
COMING    Hold stays high until the walker has passed the sampled ``dseq``,
          then ON
========  ====================================================================

``last_dseq_i`` comes through the dispatch stage, so it is sampled two
cycles after ``offline_o`` falls. By then it counts every request whose
target mask was taken while ``offline_o`` was high, and such a request is
either in the sample or includes the hart.

While going offline or offline, actions are taken and dropped, and the later
actions of a request merge into its entry and return their credit at once. A dropped request is acked as skipped once the walker has
passed it, and during GOING only after the flush. In GOING the hold is
dropped once no window is open, so that accepted requests can finish their
lookups, walks and retries. New hart requests are then kept out by
``close_o``, which is high in every mode but ON. ``pt_top`` masks the valid
and ready of both translation ports of the hart with it, outside the L1.

11. Registers and error log
===========================

``pt_regs`` registers the decoded address of an APB access in its setup
phase. A read selects its data from that register in the first access cycle
and returns it from the PRDATA register in the second, so no path runs from
PADDR to PRDATA within one cycle. At 16 harts that path crosses the die. A
global write needs no read data and completes in its first access cycle. A
command page access is forwarded to ``pt_sd_init`` in the first access cycle
and completes the cycle after that answers. The following table gives the
cycles of an access.

========  =====================  =========================  ====================
Cycle     Global write           Global read                Command page
========  =====================  =========================  ====================
Setup     decode registered,     decode registered          request registered
          PREADY set
Access 1  register written,      data selected into         ``pt_sd_init`` takes
          PREADY high            PRDATA, ERR_HI pop or      the request
                                 CNT_LO latch, PREADY set
Access 2                         PREADY high                ``pt_sd_init``
                                                            answers, PREADY set
Access 3                                                    PREADY high
========  =====================  =========================  ====================

The ERR_HI pop and the CNT_LO latch are taken in the one cycle that selects
the read data, so each happens once per read and matches the value returned.
The WERR clear of a command page happens in ``pt_sd_init`` when it takes the
request, which is also once per access. A partition mask of zero is replaced
by the default mask before it reaches the walker. Error reports reach the
16-entry log (``pt_errlog``) through merge stages that hold one pending report
per source (one per hart for its ITLB, DTLB and L2, one across the harts) and
through the initiator's and distributor's own queues. A report that meets a
full merge stage or a full log is counted as lost, one count per report. The
merge stages flag each lost report, ``pt_top`` registers the flags (four per
hart) and counts them, and the log registers that count with its own before
the saturating add, so a loss reaches ERR_STATUS three cycles after the
report.

11.1 Event counters
-------------------

``pt_counters`` holds eight programmable 48-bit counters, each with an event
select and a hart filter. Eight counters with a select cost fewer flops than
one fixed counter per event, and the per-hart events can still be counted
for one hart or for the cluster. The events reach the bank through a
pipeline, so no adder or multiplexer spans the 16 harts within one cycle.

=====  ======================  ===============================================
Stage  Place                   Work
=====  ======================  ===============================================
E0     unit or ``pt_top``      every event is registered beside its source,
                               one event vector per hart
E1     ``pt_counters``         per counter, the event of the selected hart;
                               per event, sums of four harts
E2     ``pt_counters``         per event, the sum over the cluster
E3     ``pt_counters``         per counter, the increment of the selected
                               event, registered
E4     ``pt_counters``         counter update, unless frozen
=====  ======================  ===============================================

A counter is updated in two halves of 24 bits. The lower half adds the
increment and registers its carry, and the upper half adds that carry in the
next cycle, so no carry chain spans the 48 bits in one cycle. The value
that a read sees adds the carry still in flight to the upper half, so it is
exact in every cycle.

The event vector of a hart holds one bit per single event and a count for
the entries purged and overpurged. The ITLB, DTLB and L2 slice each register
their own purge counts, and ``pt_top`` adds the three into the hart's vector.
WALK_CYCLES is formed in ``pt_counters`` from a count of walks in flight,
raised by each walk the walker accepts and lowered by each result a slice
takes. A request that the walker answers as stale without walking it sets
the hart's ``walk_stale`` bit, and its acceptance still sets ``walk``, so
WALK counts it as well.

An L1 purge clears any subset of its 48 entries in one cycle. The purge
stage counts its clear vector, and the part of it that is overpurged, and
registers the two counts.

The L2 slice clears whole classes of valid flops in one cycle (ALL, scope S,
the fragment clear of ADDR and the GPA hash clear), which would need a
popcount over 2,304 flops. The slice instead keeps running counts of its
valid entries in ``pt_l2tlb_census``, by classes chosen so that every wide
clear removes whole classes. The following table lists the classes of the
HYP build. The NATIVE build has the three V=0 classes only.

=========================================  =======
Class                                      Counters
=========================================  =======
V=0, not a fragment                        1
V=0 fragment, by G                         2
V=1, larger G-stage page, by fragment, G   3
V=1 other, not a fragment, by hash         16
V=1 other fragment, by hash and G          32
=========================================  =======

A wide clear removes the sum of the classes it hits and zeroes them. Probe,
sweep, parity and multiple-hit clears, and the way a fill overwrites, lower
the class of each way they remove, and a fill raises the class of its new
entry. The marks of the ways are the flop fields that S2 selects. They are
brought up to date with the S4 clear, the S4 write and the wide clear of the
same cycle when the op moves to S4, so that an entry cleared by two
consecutive ops is counted once. A fill in the cycle of a wide clear is
kept exactly when the array keeps it, which depends on the marks of the
entry it replaces. Assertions check in simulation, every 16 cycles, that
each class count agrees with the valid and mark flops.

The census runs behind the array so that no step of it is longer than the
clock. Its inputs are registered, the S4 write way already decoded to one
bit per way. In the next cycle each class adds up its own leaving ways, a
sum of at most 12 bits, and the sums are registered again. The class counts
are updated from these sums, so the counts lag the flops by two cycles. The
sum that a wide clear removes is added up in six groups of nine classes and
then across the groups, each in a cycle of its own. The L2 purge counts
therefore reach the counter bank three cycles after those of the L1. The
following table gives the cycle, after the cycle of the clear, in which a
purge count is first seen in a counter.

===================  ==============  ============
Purge count          Counter of one  Counter of
                     hart            the cluster
===================  ==============  ============
ITLB or DTLB         5               6
L2 slice             8               9
===================  ==============  ============

The clear of CNT_CTRL comes straight from the APB access, so it is
registered once before it reaches the 384 counter flops. The freeze reaches
the bank as the next value of CNT_CTRL[0] and zeroes the increments, which
stops the counters in the same cycles as an enable would, without putting
the freeze on the counter adders. The counters read
as zero in the cycle between, and a read that follows the clearing write
sees zero.

The marks come from the same flops as the valid bits, so a parity error in
a RAM word cannot put the class counts out of step with the flops. The
classes use none of the tag, so the census is the same whatever the tag
width.

The following table gives the flops declared in the RTL for the counters
at 16 harts, counted from the source and not from a netlist. Synthesis
removes the upper bits of the L1 and probe counts, which are constant zero.

==============================================  ======
Part                                            Flops
==============================================  ======
Counters, 8 x 48                                384
Carries between the counter halves, 8 x 1       8
Increments, 8 x 17                              136
Per-counter hart picks, 8 x 12                  96
Cluster sums (two stages, 16 events)            472
Walks in flight and cluster events              10
Selects, freeze, upper-half latch (pt_regs)     100
Per-hart event registers in pt_top, 16 x 40     640
L1 count registers, 32 x 24                     768
L2 census, 16 x 1,501                           24,016
L2 miss, merge and stale events, 16 x 3         48
Cluster events and lost reports in pt_top       66
==============================================  ======

Per hart, the L2 census holds 54 class counts of 12 bits (648), the S4
valid bit, mark and class of 12 ways (180), its registered counts (24) and
649 flops of input, sorting and group-sum registers. It is most of the
cost, and it is the price of counting one-cycle clears exactly at the
clock.

12. Walk epoch and quiesce window
=================================

A window opens with ``hold`` and ``epoch_bump`` in the same cycle (SETTLE in
section 10.1). The L1 then takes no request, and the L2 starts no lookup and
sends no walk request, while replays, fills and purges go on. The bump marks
every sent L1 miss entry and every L2 MSHR of the hart stale, whatever its
page. Once the arrays have drained, every fill that can arrive is stale, so
the only array writes of the hart are invalidations and the order of the
purges does not matter.

A stale answer is dropped where it would be written, in L2 S4 and at the L1
entry write. A stale L2 MSHR answers ``RES_RETRY``, and one whose walk was
never sent goes down the pipeline as a retry and costs no walk. A stale L1
miss entry keeps its waiters and asks again after the hold. Each L1 miss
entry and MSHR counts how often it was made stale, and an L1 miss entry also
counts each ``RES_RETRY``, so a walk ended by a shootdown does not restart
its count. A request can also be delayed with no miss entry counting for
it, while it waits for a free miss entry, or after its replay misses again
and takes a fresh entry. Each L1 therefore also counts,
per tag, the windows that open while the request is in flight. At
``STALE_LIMIT`` (2) on either count the array raises ``starving_o``, and the
agent opens no new window until that miss or request is answered, which
bounds the delay of any request by one walk after its second window. The
walk itself is not slowed by other harts' windows (section 2.2). A walk that
read its PTEs before the request either ends with ``RES_RETRY`` (section 6.3)
or, for a hart that was not targeted, cannot fill the walk caches.

12.1 Requests of an earlier context
-----------------------------------

A miss asked again after a window still walks with the context sampled when
its request was accepted. Software that reuses an ASID or VMID for other page
tables writes the register first and then shoots the ASID or VMID down, so a
miss of the old value may walk the old tables after the completion. Its
answer goes out, but nothing of it is written into the L1, the L2 or the walk
caches once the hart's registers no longer hold its context.

``pt_top`` registers each hart's ``satp``, ``vsatp`` and ``hgatp`` once
(``live_csr_q``, ``satp`` alone in the NATIVE build) and passes the view to
the hart's ITLB, DTLB and L2 slice and, for every hart, to the walker. The
access flags of the view are zero. The L1 still takes a request's context
from the raw inputs, so the register is not on the acceptance path. The
following table lists the new ports.

================  ==============================  ===========================
Port              Unit                            Type
================  ==============================  ===========================
``live_csr_i``    ``pt_l1tlb``, ``pt_l2tlb``      ``pt_hart_ctx_t``
``hart_csr_i``    ``pt_walker``                   ``pt_hart_ctx_t``, one per
                                                  hart
================  ==============================  ===========================

The L1 and the L2 compare the context of each miss entry and MSHR with the
view through ``pt_ctx_live``: MODE, ASID and root PPN of ``satp`` for V=0,
and those of ``vsatp`` with MODE, VMID and root PPN of ``hgatp`` for V=1, as
decoded for a lookup. SUM, MXR and ADUE take no part, because every hit
checks them. The walker keeps the previous cycle's raw registers of each
hart instead, so that it does not compare the context of every slot. The
following table lists the mark that each array keeps and what it stops.

==========  ==============================  ==================================
Array       Mark                            Effect
==========  ==============================  ==================================
L1 TLB      ``lost_q``, one per miss        The entry write is suppressed.
            entry, set from a registered    A page fault of a leaf to a plain
            compare and cleared when the    miss is walked again as a
            entry is allocated again        must-walk miss, and the owner and
                                            the waiters are otherwise
                                            answered as before. No request
                                            joins a marked entry
L2 slice    ``lost_q``, one per MSHR, set   The S4 write is suppressed, both
            and cleared the same way        a new entry and the overwrite of
                                            a way holding the page. Every
                                            waiter is answered
Walker      ``fill_right_q``, one per       Cleared for every slot of a hart
            slot, the right that a purge    whose registers differ from the
            also withdraws                  previous cycle's, and for a walk
                                            whose context is not live in the
                                            cycle after its acceptance
==========  ==============================  ==================================

The L1 join compares the modes and roots as well (section 4.2), so a request
of the new context never joins a miss of the old one, and a marked entry
takes no joiners either. A
request of the old context that waits in the wait buffer replays after the
answer, misses again and takes an entry of its own, which is marked in turn.

A change of the inputs in cycle c reaches the view in c+1. The L1 and L2
marks and the walker's fill right follow in c+2. From then on no L1 fill
is written, no L2 fill in S4 is written, and no walk-cache fill is made in
S2. A walk-cache fill made in c+1 is written in c+2. A walk is accepted with
the fill right and compared in the next cycle, before it can first reach S2,
so a walk taken for a context that is no longer live never fills, whether
the change came while it waited at the slice or earlier. A mark is cleared
only by a new allocation, so a change back does not restore the right of a
request of the first context. The walker compares the registers raw, so a
change of ``satp`` also withdraws the right of the hart's V=1 walks, and a
change that leaves the decoded context as it was withdraws it too. Both
cost walk-cache fills only.

The walker also keeps ``ctx_live_q`` per slot, set at acceptance and
cleared with the fill right by a context change or by the acceptance check,
but not by a purge. While it is clear, the slot's S2 sees no VS, G or
nested walk-cache hit and reads every level from memory. Once the new
context has walked, the walk caches hold entries of the new tables under
the reused ASID or VMID, and a walk of the old context that used them would
give the new tables' translation instead of its own. Such a fill needs a
read from memory, so it cannot come before the slot's flag is clear in c+2.
The flag gates the hit signals of S2 with one flop selected by the S2 slot,
the same as the fill right. The L1 and the L2 have no such gate: a request
of the old context that replays or misses after a request of the new
context filled the same page under the reused tag hits that entry and is
answered with the new translation.

Every compare ends in a flop. The L1 and L2 write enables see only the mark
of the answered entry, selected from 4 or 8 flops, so neither L1 S1 nor any
L2 stage carries a context compare. The walker's change compare covers the
three registers of each hart and ends in the slots' fill rights. Its
acceptance check selects the slot's context and the hart's view into one
context compare. Both take one cycle and stay off the step pipeline.

13. Budgets
===========

The cycle counts in this section are read from the RTL's registers, with
idle units, every AXI handshake ready at once, and a memory latency counted
from the AR handshake to the R beat. Cycle 0 is the first cycle of each path.

13.1 L1 and L2 hit
------------------

The following table gives the L1 hit and the L2 hit, counted from acceptance
at the hart port.

=====  ========================================================================
Cycle  Step
=====  ========================================================================
0      Request accepted, L1 S1 compare
1      L1 S2. A hit is registered. A miss takes a miss entry
2      L1 hit response valid. The miss request register is loaded
3      Miss request valid, L2 S1 grant
4      L2 S2 RAM read
5      L2 S3 compare and parity
6      L2 S4 answer slot
7      Answer at the L1 port, direct answer registered
8      L2 hit response valid, 6 cycles after the L1 hit point
=====  ========================================================================

13.2 Two-stage walk
-------------------

The following table gives a two-stage walk whose nested and G-stage
non-leaf levels hit the walk caches, with A and D already set and 40 cycles
of memory latency. Cycle 0 is the cycle the walker accepts the walk request.
The nested hit is at VS level 1 and the G-cache hit at G level 1 whatever
the modes, so the cycles are the same for every pair, from Sv39 over Sv39x4
to Sv57 over Sv57x4.

=====  ========================================================================
Cycle  Step
=====  ========================================================================
1      Root-tag bits of the walk's slot formed, walk waits as a pass
2      S1 PH_LOOK, walk-cache compare
3      S2 nested hit, VS leaf PTE address
4      AR handshake, from the memory port
44     R beat, taken into S1
45     S1 PH_VS_PTE check, G-stage cache compare of the leaf's guest page
46     S2 VS leaf and G-cache hit, G leaf PTE address
47     AR handshake
87     R beat
88     S1 PH_G_PTE check
89     S2 G leaf, result built
90     Result valid at the slice
=====  ========================================================================

The logic takes 10 of the 90 cycles. The walker's skid buffer and its result
register add one cycle each at the slice's ports, so the path has 4 spare
cycles against the specification's 96.

13.3 Shootdown
--------------

The following table gives a request with one single-page ADDR action to
every hart, counted from the last payload beat at the AXI port.

=====  ========================================================================
Cycle  Step
=====  ========================================================================
0      Last payload beat into the beat buffer
1      Beat written to the payload RAM
3      Request handed off, first action read
5      Action sent on the dispatch bus
6      Dispatch stage, action taken by the agents and the walker's purge queue
7      Window in SETTLE, hold and epoch bump
9      Window in APPLY, action taken by the ITLB, DTLB and L2
11     L1 done pulses
15     L2 done pulses, the last probe has left S4
17     Ack pulse, the window has closed
19     Ack matched
20     Request picked for completion
23     Status vector AW valid
24     Completion record AW valid
=====  ========================================================================

The walker takes the action at cycle 7 and has passed the request by cycle
9. The hold lasts from cycle 7 to cycle 16. Drain takes longer when lookups,
fills or replays are in flight as the hold rises. An ASID action instead
spends 256 sweep steps from cycle 10, its last step leaves S4 at cycle 268,
and its completion record follows 10 cycles later. A request queued behind
others waits for their windows, as stated in the interface specification,
section 8.6.

14. Build differences
=====================

The NATIVE build keeps one RTL source and sets narrower parameters, so the
logic of the removed features is not generated or is tied to constants. The
following table lists the differences.

====================  =======================  ===============================
Item                  HYP                      NATIVE
====================  =======================  ===============================
Modes                 Sv39, Sv48, Sv57, and    Sv39, Sv48, Sv57
                      Sv39x4, Sv48x4, Sv57x4
VPN bits in a tag     47, VA[58:12]            45, VA[56:12]
Guest physical bits   59                       none
Deepest table walk    5 levels each stage      5 levels
Most PTE reads        35                       5
VMID bits             14                       1, unused
Guest hash bits       4                        1, unused
L2 RAM word           125 bits                 110 bits
L2 guest marks        Flops beside each entry  Not built
Walk caches           VS 32, G 32, nested 16   VS 32
Walk-cache prefixes   VA[56:21], GPA[58:21]    VA[56:21]
Walker G-stage state  Built                    Tied to zero
Two-stage walk steps  Built                    Not generated
Registered context    satp, vsatp, hgatp       satp
Actions               Five kinds, two scopes   GPA, VMID and scope VS
                                               decode as malformed
====================  =======================  ===============================

In the NATIVE build ``pt_top`` ties V and HLVX of every request low, and the
hypervisor context is ignored.

15. Inter-cluster unit
======================

``pt_xc`` joins the cluster to the chip fabric through one transmit and one
receive link. It holds the link generation and is made of the five parts
listed in the following table.

==============  ==============================================================
Part            Work
==============  ==============================================================
pt_xc_rx        Receive buffer of 4 flits per virtual channel, one credit
                pulse per flit taken out, registered
pt_xc_tx        Credit counters, channel choice per flit, link output register
pt_xc_send      HELLO, REQ pick, take and action reads
pt_xc_track     Trackers, ACK match, HELLO_ACK check, late-ACK log and event
pt_xc_recv      REQ and HELLO intake, remote action RAM, contexts, ACK and
                HELLO_ACK
==============  ==============================================================

15.1 Sending a REQ
------------------

The distributor keeps a bit per slot and cluster for each REQ still to be
sent. It is set at hand-off, cleared when the link takes the REQ or the
request times out, and set again by the destination's HELLO while the
request still waits for that cluster. The bits of a slot are hidden while
its status words are being written, because the take reads the targeted
harts from the status RAM. ``pt_xc_send`` picks a destination round-robin
among those that answered HELLO and have a free tracker, and in the next
cycle the oldest slot among that destination's bits, into a register. The
pick works on a registered copy of the bits, so the distributor's logic is
not on its path. The destination's bits are selected by the registered
one-hot grant, and the oldest slot, which the matrix makes unique, is
encoded by OR.
Age is kept as a 32 x 32 matrix of flops, updated in the cycle after a
slot's first bit rises, so REQs to one destination leave in doorbell order.
A slot whose bits rise again for a REQ sent again after HELLO keeps the age
it had. The pick is checked again when it is offered, and the take
allocates the tracker. No take is offered while a matched ACK waits for the
distributor, because that ACK can resolve the picked request. REQs that are sent again after HELLO go before any
new REQ to that destination, each on the tracker it holds and with its
sequence number. Their slots reach the pick through a registered mask per
destination, one cycle behind the trackers, so the trackers' slot numbers
are not on the pick path.

In the cycle after the take, the distributor gives the sequence number,
initiating hart and action count of the slot and the status word, and the
head flit is built. The actions are read from the payload RAM through the
distributor, which grants the port in every cycle that dispatch does not
use it, and in every other cycle when dispatch reads too, so one action
every two cycles keeps the link busy. Each read is re-encoded to the
payload format into a 2-deep action queue that feeds two flits. The queue
drains only with REQ channel credits, so the reads can stop for as long as
the fabric keeps them. The slot is held by ``req_hold_valid_o`` until its
last action has been read. The request can time out and complete meanwhile,
but ``pt_sd_init`` keeps the slot until the hold falls, so no doorbell writes
the payload RAM under the link. Only one REQ is in progress at a time.

``pt_xc_tx`` chooses the channel of every flit separately. A waiting ACK
channel flit takes the link register whenever that channel has a credit,
also between two flits of a REQ, and a REQ channel flit takes it otherwise.
Head and tail marks belong to the channel of the flit, so a REQ stays whole
on its own channel and an ACK never waits for a REQ credit.

The following table gives the cycles from the hand-off of a request with
targets in one other cluster that has answered HELLO, with credits available,
the sender idle and no ACK waiting. As in section 13, the counts are read
from the RTL's registers.

=====  ========================================================================
Cycle  Step
=====  ========================================================================
0      Request handed off to the distributor
1      Status word of the cluster written, pending bit hidden
2      Pending bit visible
3      Pending bit copied into the sender, age recorded
4      Destination chosen
5      Oldest slot of the destination loaded into the pick register
6      Take: tracker allocated, status word read
7      Head flit built, first action read
8      Head flit taken by the link register
9      Head flit on the link
10     First action flit on the link, then one flit per cycle
=====  ========================================================================

15.2 ACKs and trackers
----------------------

There are 2 trackers for each cluster number, each holding its slot and
sequence number. ``pt_xc_track`` takes one flit of the ACK channel per cycle.
An ACK that matches a held tracker of a cluster that has answered HELLO is
loaded into the answer register toward the distributor and frees the tracker.
Any other ACK is dropped, logged and pulses ``late_ack_o``. ACKs are taken
only with the answer register free and the 2-deep log queue empty, so an
answer whose request times out while it waits still finds a log place.

A timeout pulse from the distributor marks the trackers of its slot stale,
and a stale tracker is freed by any ACK on it, which is then dropped. So is
an ACK taken in the cycle of its request's timeout pulse. A
tracker whose REQ waits to be sent again after HELLO is freed by the
timeout at once instead, because the destination either lost that REQ or
holds a copy that it answers with the old sequence number. A tracker is
freed in exactly these three ways (its ACK, a timeout, a HELLO), which an
assertion checks.

An ACK that arrives on the receive link resolves its request 2 cycles later.
With the local targets already done, the status vector write is taken 7
cycles after the ACK arrived, and the completion record follows it.

15.3 Remote-origin requests
---------------------------

REQ channel flits pass from the receive buffer through a head register,
which also holds the context number of the flit, so the context check starts
from flops. The buffer returns the credit when a flit moves into the head
register. A flit is taken from the head register in every cycle, with two
exceptions. A REQ head whose context is still in use stays there until the
context is free, and a HELLO stays there until it is handled. Outside a reset every REQ finds its context free. The context is
``2p + t`` (section 9.4 of the specification), and each pair of action
flits is decoded and written into the remote action RAM at context x 8 +
index in the next cycle. The write takes the RAM port, so a read by the
distributor waits for one cycle at most. A context whose tail has arrived
becomes ready, and the ready contexts are offered to the distributor one at
a time, the clusters taking turns and each cluster's contexts in arrival
order. The distributor reads the actions through ``rmt_rd`` in the same way
as it reads the payload RAM.

A finished context comes back from ``pt_sd_dist_ctx`` with its status word
and becomes an ACK in a 2-deep queue of the ACK channel, which also takes
HELLO_ACK at lower priority. The context is free from that cycle. Its
release therefore waits only on the local harts, the walker and room in the
ACK queue, and the queue drains on ACK credits alone.

15.4 Reset and link generation
------------------------------

The 4-bit link generation is held in ``pt_xc`` by flops that only the cold
reset clears. ``pt_top`` synchronizes ``cold_rst_ni`` alone through a
second ``pt_reset_sync`` for them, and ``rst_ni`` and ``cold_rst_ni``
together for the rest of the block. The generation steps by one in the
second cycle after the block's reset is released, so the first life after a
cold reset has generation 1. HELLO waits for that step, and a HELLO_ACK
that arrives before it is ignored, because it cannot answer a HELLO of the
new life. After reset
``pt_xc_send`` sends one HELLO with the generation to every other cluster on
the REQ channel, before any REQ. ``pt_xc_track`` takes a HELLO_ACK only when
it carries the current generation, and from then on the unit sends REQs to
that cluster and takes its ACKs.

A HELLO reaches the head register of the REQ channel behind every REQ that
its sender sent before it. In its first cycle there, ``pt_xc`` loads the
number of flits in the ACK receive buffer, less one taken in that cycle,
into a count that each ACK channel flit taken then lowers. These flits
arrived before the HELLO and are taken ahead of it. Once the count is zero,
the HELLO holds the ACK channel and the REQ take, and it is handled in the
first cycle with no answer waiting for the distributor, so the trackers and
REQ bits see one change at a time. An awaited HELLO_ACK of ``c`` that
arrives behind a HELLO of ``c`` makes this cluster send another HELLO, as
when the fabric delivers it late. A timeout pulse may come in the HELLO's
cycle. The trackers take it as coming first, so a tracker of the timed-out
request is freed and not marked for sending again, and the distributor
clears the request's REQ bits. Handling a HELLO from cluster ``c`` does the
following in one cycle.

- ``pt_xc_recv`` frees the contexts of ``c`` that are still arriving or
  ready, and marks those that the distributor already holds, so that their
  ACK is dropped when they finish.
- ``pt_xc_recv`` records the HELLO's generation for ``c``, replacing one
  still waiting. HELLO_ACK with that generation is queued once both
  contexts of ``c`` are free, behind every ACK queued for ``c`` before.
- ``pt_xc_track`` marks every held tracker of ``c`` for sending again and
  frees its stale ones, and the distributor sets the REQ bit of ``c`` in
  every slot still waiting for ``c``.
- When ``c`` has not yet answered this cluster's HELLO, ``pt_xc_send``
  queues another HELLO to ``c``.

The invariants of these rules are checked by the concurrent assertions in
the following table.

====================  ===========  ===========================================
Assertion             Module       Property
====================  ===========  ===========================================
recv_ctx_one          pt_xc_recv   A REQ starts only on a free context
recv_req_waits        pt_xc_recv   A REQ on a context in use is not taken
track_free_cause      pt_xc_track  A tracker is freed only by its ACK (or any
                                   ACK when stale), by a timeout of a REQ
                                   waiting to be sent again, or by HELLO
xc_hello_holds        pt_xc        A HELLO past its count takes no ACK flit
                                   and offers no REQ take
xc_hello_next         pt_xc        A HELLO past its count is handled in the
                                   cycle after its last answer is taken
track_up_current      pt_xc_track  A cluster is marked up only by its
                                   HELLO_ACK of the current generation
tx_frame_req          pt_xc_tx     REQ channel flits on the link are framed
                                   as whole messages
tx_frame_ack          pt_xc_tx     ACK channel flits carry head and tail
tx_ack_first          pt_xc_tx     A waiting ACK flit with a credit is sent
xc_gen_kept           pt_xc        The generation holds within a life
====================  ===========  ===========================================

15.5 Timing paths
-----------------

Every link output comes from a register. The longest paths are the REQ pick
(OR of 32 pending bits per cluster, a round-robin arbiter over the clusters,
the selected column and the age compare over 32 slots, into the pick
register), the ACK match (receive buffer output, tracker select by
cluster and tracker bit, 16-bit compare, into the answer register), and the
action re-encoding after the payload RAM and its decoder, which ends in the
action queue. The REQ intake (context number from the head register,
context state select, into the context state and the buffer's ready) and
the HELLO hand-off (count register, answer register, take) are shorter.
