=========================
porthole-tlb architecture
=========================

1. Block
========

One ``pt_top`` serves one cluster of ``NUM_HARTS`` harts (16 in the product,
4 for layout). Each hart has an ITLB, a DTLB, an L2 TLB slice and a shootdown
agent. One page-table walker with its walk caches, one AXI5 manager, one
shootdown initiator and distributor and one APB4 register block are shared by
the cluster. Everything runs on ``clk_i``. The asynchronous reset ``rst_ni``
is released through a two-stage synchronizer, and every unit is reset by its
output.

The build is chosen by the define ``PT_NATIVE``. Without it the HYP build
supports two-stage translation with 14-bit VMIDs. With it the NATIVE build
supports single-stage Sv39, Sv48 and Sv57, and the VMID tags, the G-stage and
nested walk caches and the two-stage walker states are removed. The file lists
``rtl/pt_hyp.f`` and ``rtl/pt_native.f`` select the build.

The following table lists the units.

=============  ===========  ==================================================
Unit           Instances    Function
=============  ===========  ==================================================
pt_l1tlb       2 per hart   Fully associative ITLB (32) and DTLB (48)
pt_l2tlb       1 per hart   2,304-entry slice in RAM macros, 8 MSHRs
pt_sd_agent    1 per hart   Quiesce, purge, walk epoch, ack, offline
pt_walker      1            8 concurrent walks, checks, A/D, purge port
pt_pwc         1            Non-leaf walk caches, inside the walker
pt_axi         1            AXI5 manager, read credits, write budget
pt_sd_init     1            Command pages, 32-slot table, payload fetch
pt_sd_dist     1            Dispatch, ack collection, status writes
pt_regs        1            APB4 registers, error log, interrupt
pt_xc          1            Inter-cluster links (not built yet)
=============  ===========  ==================================================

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
  ``entry`` holds the translation. The L1 writes it (in place if an entry
  already holds the page) unless the miss entry is stale, then replays every
  waiter. A replayed waiter checks its own access against the entry.

``RES_FAULT``
  ``fault`` holds the fault kind, the guest physical address and the implicit
  flag. When ``fault.dep`` is clear every waiter takes the fault. When it is
  set only waiters with the same access type, privilege and HLVX take it and
  the others are replayed. Each waiter builds its own cause from the fault
  kind and its access type, ``tval`` from its own VA, and ``tval2`` from
  ``fault.gpa`` (``{gpa[GPA_W-1:12], va[11:0]} >> 2`` unless the fault is
  implicit, in which case ``gpa >> 2``; zero for non-guest faults).

``RES_RETRY``
  The waiters are replayed and miss again.

A stale miss entry treats any answer as ``RES_RETRY`` and asks again once
``hold_i`` is low.

2.2 L2 slice to walker
----------------------

A walk request (``pt_walk_req_t``) carries the MSHR number, VA[63:12], the
access type, privilege, HLVX and walk context. The walker answers every
accepted walk exactly once with a ``pt_fill_t`` (valid/ready, one hart per
cycle) whose ``id`` is the MSHR number. The walker answers ``RES_RETRY`` for
a walk it ended because a shootdown targeted its hart. The slice drops the
result of a stale MSHR (no array write) and answers ``RES_RETRY`` to its
waiters.

A leaf entry from the walker holds the translation at the size that the
slice and the L1 will cache:

* ``size`` is the smaller of the VS-stage (or single-stage) leaf and the
  G-stage leaf.
* ``frag`` is set when the single-stage or VS-stage leaf is larger than
  ``size``. The L2 additionally sets it for a leaf larger than 1 GiB that it
  stores as a 1 GiB fragment.
* ``ghash`` is ``pt_ghash`` of the guest physical page number of the entry,
  and ``gbig`` is set when the G-stage leaf is larger than 2 MiB or the
  G-stage is Bare. Both are zero for V=0.
* ``perm`` holds the VS-stage (or single-stage) R, W, X, U and D bits and
  ``gperm`` the G-stage R, W, X and D bits (all ones for V=0).

2.3 Walker to AXI manager
-------------------------

A walker request (``pt_walk_mem_req_t``) is an 8-byte read of the PTE at
``addr``, or with ``atomic`` set an AtomicCompare of the 8-byte PTE at
``addr`` with ``compare`` and ``swap``. Each slot has at most one request
outstanding. The answer returns the 8 bytes read (the old value for an
AtomicCompare) and ``err`` for a SLVERR or DECERR response.

2.4 Shootdown agent to ITLB, DTLB and L2 slice
----------------------------------------------

=================  ===========================================================
Signal             Meaning
=================  ===========================================================
``hold_i``         Accept no new hart request (L1), start no new L2 lookup
                   or walk request (L2). Replays, fills and purges go on.
``epoch_bump_i``   One-cycle pulse: mark every outstanding miss entry (L1)
                   or MSHR (L2) stale and count the mark.
``flush_i``        One-cycle pulse: clear every valid bit.
``drained_o``      No request is in a lookup pipeline stage.
``busy_o``         Some accepted request or miss is still outstanding.
``starving_o``     Some miss has been made stale ``STALE_LIMIT`` times.
``purge_*``        One action (``pt_purge_t``) per transfer.
``purge_done_o``   One bit per agent FIFO tag, pulsed when that action is
                   fully applied. Several bits may pulse in one cycle.
=================  ===========================================================

An action is applied to every entry that it covers (section 3). The L1
compares every entry in parallel over two cycles. The L2 probes the sets that
an ADDR action can touch and clears the flop-held matches of fragment and
guest hash marks. It applies every context-wide action (ASID, VMID, GPA with
more than one 2 MiB frame, and VS-scope ALL) in a sweep of all 256 sets, and
every such action that it holds when a sweep starts is applied by that one
sweep. ALL in scope S or everything clears valid flops in one cycle.

2.5 Dispatch bus
----------------

``pt_sd_dist`` drives one ``pt_sd_disp_t`` per cycle with a per-hart target
mask. A transfer completes when the walker's purge port and every targeted
agent are ready. Every request with at least one local target, online or not,
is sent to the walker. The actions of one request are sent back to back, the
first marked ``first`` and the last ``last``. ``dseq`` numbers requests in
dispatch order. ``last_dseq_o`` is the ``dseq`` of the last request sent, and
the walker's ``purge_done_dseq_o`` is the ``dseq`` of the last request it has
fully applied. Both start equal after reset. Order is compared with
``pt_dseq_le``.

2.6 Agent to distributor
------------------------

An agent sends one ack pulse (``pt_sd_ack_t``) per request it was targeted
by, with ``skipped`` set when the hart was offline or went offline before
applying the request. ``offline_o`` is the effective offline state used by
dispatch. It rises only after the hart's ports are closed, every accepted
request has completed and every valid bit is cleared, and falls when the hart
is taken back as a target.

3. Coverage of an action
========================

An entry is covered by an action when all the conditions of its row hold.
An entry whose ``frag`` flag is set is treated as covering its whole original
page, so every ADDR action of its scope covers it (an allowed overpurge). A
V=1 entry is covered by a GPA action when ``gbig`` is set or its ``ghash``
equals the hash of a 2 MiB frame that the range overlaps (an allowed
overpurge for hash aliases).

=======  ====================================================================
Kind     Covered entries
=======  ====================================================================
ADDR     Scope S: V=0. Scope VS: V=1 with the action's VMID. The entry's
         page overlaps [vpn, vpn + pages). With ``use_asid``, global entries
         and entries of another ASID are kept.
ASID     Scope S: V=0, not global, same ASID. Scope VS: V=1, same VMID and
         ASID, not global. Walk-cache entries of that ASID are included.
GPA      V=1 entries of the action's VMID (every VMID with ``every``) as
         stated above, and nested walk-cache entries of that VMID.
VMID     Every V=1 entry and walk-cache entry of the VMID.
ALL      ``every``: every entry. Scope S: every V=0 entry. Scope VS: every
         V=1 entry of the VMID. Walk-cache entries of the same scope.
=======  ====================================================================

ADDR and GPA actions keep non-leaf walk-cache entries, as the privileged
architecture requires a fence without an address after a non-leaf PTE
changes.
