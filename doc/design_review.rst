====================
porthole-tlb review
====================

1. Findings
===========

The architecture was reviewed before design work by reading it against the
requirements and working concrete cases through it. A second set of cases
was worked on the specification later. Rows 24 to 29 come from the first
protocol model of the inter-cluster link, which was checked while its RTL
was written. Rows 30 to 32 come from a review of the revised reset rules of
the link, and row 33 from the link model of those rules, which was run
before their RTL. Rows 34 to 37 come from the review of the Sv57x4 change of
release 1.1. Rows 34 and 35 are faults of release 1.0 that the change would
have carried over, and rows 36 and 37 are rules of the change itself. Row
38 was found by reasoning after the release 1.0 translation fixes. Rows 39
to 42 come from the review of the register stages on the cluster-wide buses,
and rows 43 and 44 from the shootdown messages model of those stages, which
was run before their RTL. Row 45 was found by the seeded random family
(random_walker_race) on the release 1.0 RTL, and row 46 by reasoning while
the specification of release 1.1 was written. Row 47 was found by
measuring the walker-bound shootdown cost, and row 48 by the shootdown
tests of release 1.1. Rows 49 to 51 were found after release 1.1: row 49 by
reading the privileged architecture's rule that an address-translation cache
must appear private to its hart, row 50 by a case of the link's credits
worked against the timeout rule, and row 51 by the seeded random family at 4
harts. Row 52 was found by measuring the shootdown cost at full
translation rate after the walk caches became private, and row 53 by a case
of many timeouts falling due at once worked against the timeout rule. The
following table lists every fault found, its severity, the change made, and
the test or run that covers it. Tests are
named as in the regression lists of the top-level testbench
(``dv/tests/cases``), unit testbenches as ``unit-NAME``, and protocol model
runs as ``model-NAME``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 10 30 15

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A walk for page P finishes one cycle before or after the agent's probe
       of P's set. Stale marking came after the probes, so the old
       translation was written and answered after the ack.
     - Serious
     - The walk epoch is bumped when the window opens, before drain and
       probes. The stale bit is tested where a fill writes the L2 array and
       the L1 entry.
     - sd_stale_fill, unit-l2tlb, model-sd_window
   * - 2
     - Misses were compared as 4 KiB pages, but a walk can return a 2 MiB
       leaf. A miss outside the purged 4 KiB page installed the old
       superpage after the ack.
     - Serious
     - The epoch marks every outstanding miss of the hart, with no page
       compare.
     - sd_stale_fill, model-sd_messages
   * - 3
     - A load and a store merged on one page received the load's
       permission fault and tval. A fetch behind a load on an execute-only
       page faulted although legal.
     - Serious
     - A walk returns a leaf that each waiter checks on replay, or a fault.
       Faults that depend on the access go only to waiters of the same
       access type and privilege, and the others ask again.
     - merge_access_types, unit-l1tlb
   * - 4
     - A request whose only target was offline completed before the walker
       had purged its walk caches. The hart came online and walked through
       a stale entry.
     - Serious
     - The walker is a completion term of every request with a local
       target. A hart coming online keeps its ports closed until the walker
       has applied every earlier request.
     - sd_offline, model-sd_messages
   * - 5
     - A walk for an uncovered page refilled the walk-cache path that an
       address purge had removed, so later walks read the old leaf.
     - Serious
     - Address actions remove leaf translations only. Applying a request
       withdraws the walk-cache fill right of every walk in flight.
     - unit-walker, sd_kinds
   * - 6
     - A fifth miss held L1 stage 2 with all miss entries busy, so replays
       and the shootdown drain deadlocked.
     - Serious
     - Missing requests leave the pipeline into a wait buffer sized for every
       accepted request. The drain counts pipeline stages only.
     - miss_full, unit-l1tlb
   * - 7
     - A silent cluster held back every later request, and two busy clusters
       could deadlock on each other's credits.
     - Serious
     - End-to-end flow control with reserved remote contexts and trackers.
       Local dispatch never waits for the link.
     - xc_silent_peer, chip_blocked, model-xc_link
   * - 8
     - A late acknowledgement of a timed-out request was taken for a newer
       request with the same slot and generation.
     - Serious
     - Trackers are freed only by their own acknowledgement. Local
       acknowledgements carry the dispatch sequence number as well as the
       slot.
     - xc_late_ack, xc_bad_acks, unit-xc, model-xc_link. Local acks:
       unit-sd
   * - 9
     - Two reserved credits could not carry the writes of two overlapping
       requests within 40 cycles.
     - Serious
     - Shootdown writes have their own budget of 4 on one ID.
     - unit-axi, sd_two_initiators
   * - 10
     - A single-page request in the window of an ASID sweep waited for the
       sweep, two ASID actions took two sweeps, and a stream of requests held
       a hart without bound.
     - Serious
     - Each request is acknowledged when its own actions are done. The L2
       sweep keeps rolling, so a context-wide action joins the sweep in
       progress and is done 256 steps after it was taken. A window stops
       admitting requests after 64 cycles.
     - sd_asid_latency, unit-l2tlb
   * - 11
     - A status or completion write error lost the completion.
     - Minor
     - The error is logged, raises the interrupt and shows in the command
       page.
     - sd_write_error
   * - 12
     - The measuring points of the 6-cycle and 96-cycle figures were not
       defined.
     - Minor
     - Defined in the interface specification, sections 4.1 and 5.
     - l2_hit_latency, unit-walker
   * - 13
     - A fill's RAM write collided with a read on the one-port RAM.
     - Minor
     - One bubble in the first L2 stage per fill.
     - unit-l2tlb
   * - 14
     - The superpage way shape fits no macro well.
     - Minor
     - The 64-row ways gang narrow macros behind the RAM wrapper.
     - Not run yet (layout)
   * - 15
     - The 4-hart layout is far above 40,000 cells.
     - Minor
     - Laid out whole, with the size stated.
     - Not run yet (layout)
   * - 16
     - Payload, status and agent queue storage was not placed.
     - Minor
     - Payload RAM 256 x 128, status storage per slot, agent action FIFOs
       with back-pressure.
     - sd_all_harts
   * - 17
     - A D-bit upgrade left two L1 entries for one page.
     - Minor
     - Fills overwrite an entry that holds the page. Stores to clean pages
       and G-stage permission failures are walked again.
     - ad_update, unit-l1tlb
   * - 18
     - A walk that outlived a shootdown read a page-table page that software
       had freed after completion, and set A in the new owner's data with an
       AtomicCompare.
     - Serious
     - Applying a request ends every walk in flight of the targeted harts.
       Such a walk issues no further read or AtomicCompare and its miss asks
       again from the root.
     - review_walk_after_purge, unit-walker
   * - 19
     - A combined two-stage entry smaller than its 2 MiB VS-stage leaf was
       cached in two 4 KiB sets. A one-page address action removed only one
       of them.
     - Serious
     - Entries smaller than their VS-stage or single-stage leaf carry a
       fragment mark in flops. Every address action of the scope removes
       them.
     - review_frag_addr
   * - 20
     - A hart going offline was skipped by dispatch before it had drained,
       and its outstanding walk filled an old translation after completion.
     - Serious
     - Dispatch uses the agent's effective offline state, which is set only
       after the hart has drained and flushed.
     - review_offline_race, sd_offline, model-sd_messages
   * - 21
     - A one-page guest-physical action needed a 256-set sweep and missed the
       40-cycle and 3% figures.
     - Serious
     - Each V=1 entry keeps a hash of its guest 2 MiB frame and a large-page
       mark in flops. GPA actions clear matches in one cycle.
     - review_gpa_single_page, sd_kinds, unit-l2tlb
   * - 22
     - A hart going offline during a multi-action dispatch filled its action
       FIFO and deadlocked dispatch, the walker and the agent.
     - Serious
     - An agent going offline keeps accepting and discarding actions and
       acknowledges them as skipped after its flush and the walker.
     - review_offline_multi_action, model-sd_messages
   * - 23
     - A stream of shootdowns kept sending a hart's miss back, so it never
       completed.
     - Serious
     - A miss sent back twice holds off the hart's next window until it is
       answered. A miss answered RETRY keeps its entry and its count.
     - review_starvation, model-sd_messages
   * - 24
     - A peer that reset took a REQ after its reset and refilled its TLBs
       before applying it. Its HELLO then marked its targets skipped, so the
       request completed while a target held a covered translation, and the
       next REQ on the freed tracker met the busy context.
     - Serious
     - HELLO no longer marks targets skipped. Every REQ to the reset cluster
       that waits for its ACK is sent again on the tracker it holds, with the
       same sequence number, and completes from the ACK.
     - model-xc_link, xc_cx_req_after_reset, chip_cluster_reset
   * - 25
     - An ACK sent before a peer's reset was overtaken by its HELLO on the
       other channel. The HELLO freed the tracker, the resent REQ used it,
       and the old ACK then freed it again while the peer still held the
       resent REQ.
     - Serious
     - A HELLO no longer frees a live tracker. Its REQ is sent again with the
       same tracker and sequence number, so an ACK sent before the reset
       resolves the request it answers, and the ACK of the copy no longer
       matches a tracker and is dropped as late. (The first fix, HELLO on
       both channels, was withdrawn with the revised reset rules.)
     - model-xc_link-two_resets, xc_cx_ack_overtaken
   * - 26
     - An ACK that resolved a request between the HELLO and the resend left
       the resend armed, so the request was sent a second time and
       acknowledged twice.
     - Minor
     - A resolve clears the pending resend of its cluster.
     - model-xc_link, xc_cx_ack_before_resend
   * - 27
     - A context whose request was already being dispatched locally could
       not be withdrawn when its sender's HELLO arrived, and the sender's
       next REQ on that tracker could find it busy.
     - Serious
     - The context finishes locally with its ACK suppressed, and HELLO_ACK is
       sent only once every context of the sender is free.
     - model-xc_link, unit-xc
   * - 28
     - A request timed out while its tracker waited for an ACK that a peer
       reset had lost. The tracker stayed held for good, and later requests
       to that peer had one tracker.
     - Minor
     - Any ACK on the tracker of a timed-out request frees it, and the peer's
       HELLO frees it too.
     - model-xc_link, xc_cx_timeout_reset
   * - 29
     - A REQ taken by a cluster after its reset and before its HELLO is
       handled, or the REQ of an already timed-out request, can hold a
       context that the sender believes free. The next REQ on that tracker is
       dropped and its request times out. A cluster that resets twice before
       its HELLO is handled everywhere has not been shown safe.
     - Serious
     - A REQ that finds its context in use waits at the head of the REQ
       channel until the context is free, and is never dropped for it. A
       4-bit link generation, kept across the cluster reset, travels in
       HELLO and is echoed by HELLO_ACK, and only the current one is taken.
       HELLO travels on the REQ channel only and is handled in its place.
     - model-xc_link-two_resets, model-xc_link-three_resets,
       xc_cx_req_taken_twice, xc_cx_timeout_reset, xc_cx_peer_reset_again,
       chip_reset_twice, unit-xc
   * - 30
     - Two clusters reset together and one sends HELLO again. It takes the
       answer to its first HELLO, sends a REQ and resets again, and then
       takes the answer to its second HELLO in its third life. Sequence
       numbers restart at a reset, so the ACK of the REQ of the second life
       completes a request of the third that the peer never applied.
     - Serious
     - HELLO carries the sender's link generation, which only the cold
       reset clears, and HELLO_ACK echoes it. A HELLO_ACK of any other
       generation is ignored.
     - model-xc_link-stale_answer, xc_stale_hello_ack, xc_generation_wrap
   * - 31
     - A cluster resets and loses a peer's REQ. The peer queues it to be sent
       again, and the request times out before the copy leaves. The timeout
       cancels the copy, and the tracker waits for an ACK that never comes.
       Two such leaks stop every request from that peer.
     - Serious
     - A timeout that cancels a copy not yet sent frees its tracker at once.
     - model-xc_link-timeout, xc_resend_timeout, unit-xc
   * - 32
     - Two clusters reset together and each sends again an 8-action REQ that
       the other already took. Each copy waits for its context at the head
       of the other's REQ channel and fills the buffer. Each transmitter is
       inside its REQ with no credit and cannot send the ACKs that would
       free those contexts.
     - Serious
     - ACK flits are sent between the flits of a REQ whenever an ACK credit
       is free, so ACKs never wait for REQ credits.
     - xc_credit_cycle, chip_reset_together, unit-xc (both units reset with
       slow harts). The link model does not show this rule to be needed at
       the sizes it runs (Protocol models, section 5).
   * - 33
     - Two clusters reset together, and each takes the other's HELLO before
       the HELLO_ACK and queues its own HELLO again. One takes the HELLO_ACK
       and sends a REQ, which overtakes its queued HELLO. The peer dispatches
       the REQ, then handles the HELLO behind it and suppresses the REQ's
       ACK. Nothing sends the REQ again, and its tracker is lost.
     - Serious
     - A HELLO queued again to a cluster leaves before any REQ to that cluster
       that has not started.
     - model-xc_link-both_reset, xc_mc_hello_again_first
   * - 34
     - V=1 with vsatp Bare under Sv48x4. Guest physical pages 0x0 and
       0x1_0000_0000_0000 have the same VA[47:12] tag, so an access to the
       second page hit the entry of the first and returned its host address,
       and an ADDR action at one page removed both. Sv57x4 would lose bits
       58:57 in the same way.
     - Serious
     - The HYP tag holds VA[49:12], the widest guest physical address of
       release 1.0 (VA[58:12] in release 1.1), and actions compare the same
       bits. A lookup out of range for its modes never hits.
     - review_tag_sv48x4, review_tag_sv39x4. On the release 1.0 RTL
       review_tag_sv48x4 failed at the first access to the page at bit 48,
       which returned the host address of the page at 0, and
       review_tag_sv39x4 passed.
   * - 35
     - A miss for VA X is accepted under satp with root R1 and ASID 5.
       Software writes satp with root R2 and ASID 5 and shoots ASID 5 down on
       its own hart. The window sends the miss back, and it asks again with
       its own context, walks R1's tables, which are still in memory, and
       fills the walk cache, the L2 and the L1 with ASID 5. After completion
       X under the new context returns R1's translation. The same holds for
       vsatp with a reused ASID and for hgatp with a reused VMID.
     - Serious
     - No L1, L2 or walk-cache entry is written for a request whose sampled
       context (MODE, ASID or VMID, and root of each register it uses) is no
       longer the hart's live context. The request is still answered with
       its own translation or fault. Its walk also uses no walk-cache entry,
       because entries of the new tables can hold the reused tag (found by
       the random family once the first fix was in).
     - review_reuse_asid_waiting, review_reuse_asid_walking,
       review_reuse_vs_asid_waiting, review_reuse_vs_asid_walking,
       review_reuse_vmid_waiting, review_reuse_vmid_walking,
       review_context_back, review_reuse_asid_after_new_walk,
       review_reuse_vs_asid_after_new_walk,
       review_reuse_vmid_after_new_walk, unit-walker, and ASID and VMID
       reuse in the random family.
       On the release 1.0 RTL every review_reuse test failed, in both
       builds where it runs: an L1 entry of R1's tables was left after
       completion, and the first load of X under the new context returned
       R1's frame. review_context_back passed.
   * - 36
     - An action carries no mode, and one hart can hold entries of an Sv39
       guest and of an Sv57 guest of other VMIDs, so a compare of the address
       bits of each mode had no mode to use.
     - Serious
     - Every compare uses the whole tag width and ignores the address bits
       above it. Entries hold the sign-extended address bits of their
       request, and software passes a valid address of the mode whose
       entries it removes.
     - sv57_purge_modes (one action over entries of every mode at once),
       sv57_purge_high_bits, sv57_purge_wrap, review_tag_sv48x4, and the
       unit cases of the L1 and L2 benches at the 47-bit tag.
   * - 37
     - The plan asked for a fence on every change of MODE, but the privileged
       architecture lets a guest switch vsatp between Bare and Sv57 without
       one. hgatp, in contrast, needs HFENCE.GVMA for a change to or from
       Bare.
     - Minor
     - The fence rule names the paged modes for satp and vsatp and every
       change for hgatp. V=1 entries keep their vs_bare tag.
     - sv57_mode_vsatp_bare (Bare to Sv57 and back without a fence),
       sv57_mode_satp, sv57_mode_hgatp (the owed shootdowns after paged
       mode changes under a reused ASID or VMID), guest_vsatp_mode, and
       random_reconfig seeds 7 and 8, which mix these changes into the
       seeded random traffic.
   * - 38
     - A miss for page X is outstanding under satp root R1 and ASID 5.
       Software moves satp to root R2 under ASID 5, and a request for X is
       accepted in the cycle of the change. The L1 join compare left the
       roots out, and the entry's context mark follows the live registers
       one or two cycles late, so the request joined the old miss. A
       self-targeted ASID action sent the miss back, it walked R1's tables,
       and the joined request of the new context was answered from R1 after
       completion. The same holds for vsatp and for hgatp with a VMID
       action.
     - Serious
     - The L1 join compares V and the MODE, ASID or VMID and root of every
       register that the translation uses, as the L2 MSHR join does. The
       compare reads registers only and stays in stage 2, where an entry
       allocated in the cycle before is already in its flops, so it needs no
       bypass.
     - review_join_satp, review_join_vsatp, review_join_hgatp,
       review_ctx_hit_l1, review_ctx_hit_l2, review_ctx_flip_1,
       review_ctx_flip_2, review_ctx_flip_3, unit-l1tlb.
       On the release 1.0 RTL the three join tests failed in every build and
       seed where they run: the fetch of a page that faults under R1,
       accepted in the cycle of the change, took R1's page fault (cause 12)
       after completion, where R2 maps the page. Requests accepted one to
       four cycles after the change, and a page that both roots map, were
       answered correctly. The unit case failed there in the same way.
   * - 39
     - MSHR 2 walks X (a long two-stage walk W1 of the old PTE). A window
       marks it stale with a count of one, it asks again, and W2, a warm walk
       of the new PTE, returns first and is dropped by the count. W1's old
       translation then arrives with the count at zero and is written, so the
       hart hits the old page after completion. If the MSHR is reused for
       page Q meanwhile, W1's result is taken as Q's.
     - Serious
     - An MSHR has at most one walk in flight. A stale MSHR whose walk is out
       (in the walker, a register stage or the slice's result buffer) stays
       issued until that result returns and is dropped, and only then asks
       again or retires. The release 1.0 RTL already kept this, and
       assertions of the slice and the MSHR proof now check it.
     - review_stale_slow_walk, unit-l2tlb, formal-l2tlb_mshr
   * - 40
     - Agent 5 sweeps 256 sets with 3 of its FIFO entries used. Through the
       registered full flag and the dispatch register the distributor sees
       room for two more cycles, so one or two actions reach a full FIFO and
       are lost, or are held for agent 5 alone and break the rule that every
       target takes an action in the same cycle.
     - Serious
     - Dispatch goes by credits, one per entry of each agent's action FIFO
       and of the walker's purge queue, returned through one register. The
       first action of a request waits until every target holds credits for
       the whole request, because the agent testbench found that a hart going
       offline in the middle of a request could otherwise hold its remaining
       actions forever.
     - review_sweep_backlog, review_partial_offline, unit-sd, unit-agent
   * - 41
     - Under walker-bound guest traffic every slice's two skid entries are
       full. At each single-page shootdown to 16 harts the 32 queued requests
       belong to MSHRs that the window has just marked stale, yet each is
       walked (about 95 cycles) and dropped, 3,040 of 16,000 slot-cycles in
       each 2,000-cycle period, far over the 3% throughput figure.
     - Serious
     - A walk request carries its slice's epoch count, and the slice's
       current count reaches the walker through one register. A request of
       an older epoch, or one buffered when the count moves, is answered at
       once as stale without a walk, and WALK_STALE (event 21) counts it.
     - sd_throughput_walker_bound, unit-walker, unit-l2tlb. On the release 1.0
       RTL, which has no skid buffers, the test measured a cost of 11.49% at
       16 harts and 4.10% at 4 harts, where stale misses were walked.
   * - 42
     - Hart 3 has a walk of the old PTE out and its online bit is cleared. A
       request for that page is dispatched and, on the plan's wording, marks
       hart 3 skipped at once and completes. The walk then fills the L2 and
       answers the load with the old address before the flush.
     - Serious (wording)
     - None in the design. The specification (section 8.7) acknowledges such
       a request as skipped only once the hart's TLBs are clear and the
       walker has applied it, and the plan's wording now says the same.
     - review_offline_walk
   * - 43
     - The distributor sends a request to one hart while an earlier request
       is still in the dispatch register, because the walker's purge queue
       looks empty. The register then delivers the second request into a
       full queue.
     - Serious
     - Credits as in row 40, counted at the distributor, so an action in the
       register already holds its queue entry.
     - proto_c11, model-sd_messages (case C11)
   * - 44
     - Another hart's walk reads the old PTE and fills the walk cache. The
       target goes offline, is flushed and has its online bit set again. The
       request is dispatched without it, and the target takes its snapshot of
       the last dispatched request before the dispatch register has brought
       the new number, opens its ports, walks through the old walk-cache
       entry and keeps the old translation after completion.
     - Serious
     - The agent takes its snapshot two cycles after it leaves the offline
       state, once the dispatch register has delivered every request that
       was dispatched without it.
     - proto_c12, model-sd_messages (case C12)
   * - 45
     - A fetch of V=1 is accepted while its hart goes offline, and the L2
       holds its two-stage leaf, whose G-stage permission has no X. The
       hart's vsatp and hgatp change, so its ITLB miss entries are marked
       and their fills are not written. The fetch misses as a plain miss, the
       L2 answers the leaf, the L1 check needs a walk to report the guest
       address, nothing is written, and the fetch replays and misses again,
       every 9 cycles without end. The ITLB never goes idle, so the hart
       never finishes going offline and every later request to it times
       out. A store to a clean page loops in the same way in both builds.
     - Serious (hang)
     - A leaf answer that the requester must walk marks the requester and
       every waiter of the same walk, and a marked request replays as a
       must-walk miss, which the L2 walks, whether or not the entry was
       written.
     - hang_must_walk_gone_context, random_walker_race, unit-l1tlb. Before
       the fix random_walker_race seed 1 (HYP) never answered the fetch at
       4 harts and timed out a request at 16 harts, and
       hang_must_walk_gone_context failed in both builds, its store never
       answered.
   * - 46
     - V=1 with vsatp Bare and hgatp Sv48x4: a load at VA
       0x0100_0000_0000_0000 is a guest-page fault, since the guest physical
       address is the whole VA. The fault record held the guest physical
       address in 56 bits, so ``tval2`` read 0 instead of
       0x0040_0000_0000_0000.
     - Serious (wrong fault value)
     - The fault record carries the guest physical address in 64 bits, and
       the walker's range check under vsatp Bare puts the whole VA in it.
     - guest_bare_range, which failed at bit 56 on the release 1.0 RTL.
   * - 47
     - One single-page shootdown to every hart each 2,000 cycles under
       walker-bound guest traffic. Each window ended every walk in flight
       of its targets (8 slots per window) and the slices dropped every
       result in flight, although a single-page action covers almost none
       of those walks. With walks of 466 cycles on average the cost was
       4.58% at 16 harts, against 3%.
     - Minor (performance)
     - An ADDR action removes no walk-cache entry, so it no longer ends
       walks. Each MSHR that a window meets keeps the smallest page
       size at which an ADDR action of the window overlaps its page in its
       context, and a result at least that large, a fault, a retry or a
       fragment is dropped and walked again. Other action kinds end walks
       and make MSHRs stale as before. The protocol model's window run was
       extended with a second page first, and a variant that compares at
       4 KiB only finds its case. The block proof of the MSHRs found that
       a later window's bump erased an earlier window's stale mark, fixed
       before the RTL landed.
     - sd_throughput_walker_bound (-0.68% at 16 harts), the scope tests
       scope_superpage_walk, scope_superpage_result_in_window (the model's
       case), scope_small_page_walk, scope_unrelated_walk,
       scope_global_asid, scope_asid_then_addr and the census
       scope_walker_bound_census, model-sd_window, formal-l2tlb_mshr.
   * - 48
     - A walk returns a 512 GiB or 256 TiB leaf. The L2 stores it as the
       1 GiB piece that holds the VA, and answered the L1 with that piece
       too, so the L1 held a 1 GiB fragment where the specification has it
       hold the whole leaf. Every removal was right, but an access to
       another GiB of the page missed the L1 and went to the L2, and
       PURGED and OVERPURGED counted the extra L1 pieces. Release 1.0 had
       the same behaviour for 512 GiB leaves.
     - Minor (performance, counts)
     - A fill answers the L1 with the walker's whole leaf, and only the
       RAM word keeps the piece. An L2 hit on a piece still answers the
       piece, marked as a fragment.
     - sv57_huge_pages, sv57_purge_4k_in_superpage,
       sv57_purge_straddle_512g, sv57_purge_gpa_256t, sv57_purge_high_bits
       (all failed on the first release 1.1 RTL), unit-l2tlb
       (whole_leaf_fill).
   * - 49
     - Harts 0 and 1 run Sv39 under ASID 5 with roots A and B, both new to
       them, and translate the same 24 pages. The walk caches matched an
       entry on V, mode, VMID, ASID (or G) and prefix only, so a walk of one
       hart used the non-leaf pointers that the other hart's walk had
       cached, and up to half of the answers were the other hart's
       translation. The same happened under one VMID with two G-stage
       roots, and with global tables. The privileged architecture lets
       software give one ASID or VMID other tables on another hart.
     - Serious
     - Every entry of the VS, G-stage and nested banks records the hart
       whose walk filled it, and a lookup matches only its own hart's
       entries, global ones included. Actions and partitions ignore the
       hart, so an action still removes what it did before.
     - private.list (the 15 runs failed on the earlier RTL with 228 to 300
       wrong answers of 600), unit-walker (walk caches private to each hart).
   * - 50
     - SD_TIMEOUT is 200 and peer cluster c takes REQs but never acks. The
       fabric stops returning REQ credits after the head and three flits of
       an eight-action REQ to c, and holds them for 1,500 cycles. The
       request timed out on time, but its slot could not complete while the
       link still read its actions, so its status vector and completion
       record came about 1,540 cycles after its last payload beat, and never
       while the fabric stayed backed up.
     - Serious
     - A request completes on time whatever the link holds. The initiator
       keeps the slot of a request that completed while the link still
       reads its actions, and frees it once the last action is read, so no
       doorbell can overwrite the payload under the REQ. At most one slot
       is kept, as the link sends one REQ at a time.
     - xc_timeout_req_held, xc_timeout_req_held_long (both failed on the
       earlier RTL), unit-sd (held_req).
   * - 51
     - Hart 0 fetches page P in S-mode under ASID 1 and root R1, and a
       second fetch of P waits on the same ITLB miss. The hart moves to root
       R2 under the same ASID and an ASID action is completed. A load under
       R2 fills the L2 with R2's leaf of P, which has U set. The waiting
       fetch replays, hits that entry and took its permission fault as its
       own answer, an instruction page fault where R1 gives a translation.
     - Serious
     - An entry of the live tables may give a request of an earlier context
       its translation but never its page fault. A replay whose context is
       no longer live, and the owner of a fill whose miss entry is marked
       lost, walk their own tables instead of taking the entry's fault.
     - random_reconfig seed 1 (NATIVE, failed at 4 harts on the earlier
       RTL), review_gone_fault_l2 and review_gone_fault_l1 (both failed on the earlier RTL), unit-l1tlb (live entry fault).
   * - 52
     - 16 harts run one Sv48 space of 24 random 4 KiB pages at full rate
       with 40-cycle memory, and every 2,000 cycles a remapped page is shot
       down on every hart with one ADDR action. With each walk-cache entry
       private to its hart, each hart walked the page from near the root
       and 16 long walks filled the eight slots, so the TLBs stalled and the
       shootdowns cost 5.3 to 6.5% of the accepted requests against the 3%
       of the requirements, with 54 to 64 PTE reads per shootdown.
     - Serious
     - Walk-cache entries record the roots of their tables instead of the
       hart, so harts of the same tables share them and an ASID or VMID of
       other tables never hits. A walk request equal to a walk in flight of
       another hart that has met no purge takes that walk's result. A full
       mask gives up an entry of the fill's level or above, so the pointers
       nearest the leaves stay.
     - sd_rate_cost seeds 1 to 8 (all failed on the earlier RTL), join.list,
       join_proto.list (the join cases of the shootdown messages model),
       unit-walker (root tags, joins and the victim level), model-sd_messages
       with the join.
   * - 53
     - SD_TIMEOUT is written over 31 requests that have waited longer. The
       specification gave each a timeout within 35 cycles, but the
       distributor times out a slot only while it has room to log it, and
       each completion holds room until its second write response, so the
       last was logged about 154 cycles after the write.
     - Minor
     - The specification gives requests that fall due together a bound of
       40 cycles after the second write response of the one before the last
       to complete. The RTL is unchanged.
     - xc_timeout_table_full (checks that bound, both builds).
