=======================
porthole-tlb interface
=======================

1. Overview
===========

``pt_top`` translates virtual addresses for the harts of one cluster and
carries out TLB shootdowns requested by those harts. Each hart has an ITLB
port, a DTLB port and a set of context inputs. The cluster has one AXI5
manager port toward the coherent L2, one APB4 slave port for registers and
command pages, a pair of inter-cluster links, a cluster number strap and an
error interrupt. Everything is synchronous to ``clk_i``.

The block is built in two variants selected at compile time.

========  ================================================================
Build     Translation
========  ================================================================
HYP       Sv39, Sv48 and Sv57 for V=0. For V=1, Bare, Sv39, Sv48 or
          Sv57 VS-stage over Bare, Sv39x4, Sv48x4 or Sv57x4 G-stage, in
          every combination. 14-bit VMIDs.
NATIVE    Sv39, Sv48 and Sv57, single stage. V=1 requests are treated as
          V=0, HLVX requests as plain loads, and the hypervisor context
          inputs are ignored.
========  ================================================================

2. Clock and reset
==================

The block has one clock domain and two asynchronous, active-low resets.
``rst_ni`` is the cluster reset and ``cold_rst_ni`` the cold reset given at
power-on of the chip. The block is in reset while either is low, and the
release is synchronized inside the block, so the block leaves reset two
cycles after the later of the two rises. Either reset clears every TLB, walk
cache, request slot, error log entry and register, abandons every walk and
shootdown in progress, and restores the register reset values. While the
block is in reset, and in the two cycles of the release, every ready output
is low and every valid output is low, so no port accepts or starts a
transfer. An access may be presented in the first cycle after that and is
accepted normally.

The two resets differ only in the 4-bit link generation of section 9.5. The
cold reset clears it, the cluster reset leaves it as it was, and the
generation steps by one, modulo 16, each time the block leaves reset, so
the block's first life after a cold reset has generation 1. A life that
ends within two cycles of leaving reset sends no HELLO and does not step the
generation. A cluster reset of one cluster while the other clusters run is
supported (section 9.5). A cold reset must be given to every cluster of the
chip at once, together with the fabric, and a cold reset of one cluster
alone while its peers run is not supported (section 9.6).

The AXI interconnect and the APB manager must be reset together with the
block. A response for a transaction issued before a reset must never reach
the block after it.

3. Ports
========

The following table lists the ports of ``pt_top``. ``N`` is the parameter
``NUM_HARTS`` (16 for the product, 4 for the layout). Per-hart ports are
packed arrays indexed by hart.

=========================  =====  ========  ===================================
Port                       Dir    Width     Description
=========================  =====  ========  ===================================
clk_i                      in     1         Clock
rst_ni                     in     1         Cluster reset, asynchronous, low
cold_rst_ni                in     1         Cold reset, asynchronous, low
cluster_id_i               in     3         Cluster number strap, static
itlb_req_valid_i           in     N         Fetch translation request
itlb_req_ready_o           out    N         Request accepted
itlb_req_tag_i             in     N x 3     Request tag
itlb_req_vaddr_i           in     N x 64    Virtual address
itlb_req_priv_u_i          in     N         Effective privilege is U (else S)
itlb_req_virt_i            in     N         V=1 (guest) access
itlb_rsp_valid_o           out    N         Response, one cycle
itlb_rsp_tag_o             out    N x 3     Tag of the request answered
itlb_rsp_fault_o           out    N         Fault (else translation)
itlb_rsp_paddr_o           out    N x 56    Physical address
itlb_rsp_cause_o           out    N x 5     Exception code
itlb_rsp_tval_o            out    N x 64    Faulting virtual address
itlb_rsp_tval2_o           out    N x 64    Guest physical address >> 2
itlb_rsp_implicit_o        out    N         Fault on an implicit VS access
dtlb_req_*                 in     as ITLB   Same as ITLB, plus the two below
dtlb_req_store_i           in     N         Store or AMO (else load)
dtlb_req_hlvx_i            in     N         HLVX load (execute permission)
dtlb_rsp_*                 out    as ITLB   Same as ITLB
hart_satp_i                in     N x 64    satp
hart_vsatp_i               in     N x 64    vsatp
hart_hgatp_i               in     N x 64    hgatp
hart_sum_i                 in     N         mstatus.SUM
hart_mxr_i                 in     N         mstatus.MXR
hart_vsum_i                in     N         vsstatus.SUM
hart_vmxr_i                in     N         vsstatus.MXR
hart_adue_i                in     N         menvcfg.ADUE
hart_hadue_i               in     N         henvcfg.ADUE
axi_aw*, axi_w*, axi_b*    both   AXI5      Write channels, section 6
axi_ar*, axi_r*            both   AXI5      Read channels, section 6
apb_p*                     both   APB4      Register port, section 7
xc_tx_*, xc_rx_*           both   64        Inter-cluster links, section 9
irq_o                      out    1         Error log not empty
=========================  =====  ========  ===================================

4. Translation ports
====================

4.1 Requests and responses
--------------------------

A request is accepted in a cycle where its valid and ready are both high.
Valid may be raised at any time and need not wait for ready. A request that
has not been accepted may be withdrawn or changed. Each TLB
accepts at most 8 requests that have not yet been answered, and the tag of
an accepted request must not be reused until it has been answered. Every
accepted request is answered exactly once by a one-cycle pulse on the
response port, with its tag. There is no backpressure on responses.

Responses may come in any order. A request that hits in the TLB is answered
two cycles after it was accepted, and a TLB accepts one request per cycle
while it hits. A request that misses the ITLB or DTLB and hits in the hart's
L2 TLB is answered six cycles after the cycle in which an L1 hit would have
answered, that is eight cycles after acceptance, when the L2 TLB is otherwise
idle. Requests that miss wait without blocking later hits.

``itlb_req_ready_o`` and ``dtlb_req_ready_o`` are low during reset, while a
shootdown holds the hart (section 8.5), while the hart is offline, and in a
cycle in which the TLB replays a waiting request.

4.2 Context
-----------

The context inputs of a hart are sampled in the cycle in which a request is
accepted, and the sampled values apply to that request until it is answered.
A change of ``satp``, ``vsatp`` or ``hgatp`` therefore never affects a request
that was already accepted. Software must make a context change visible in
the usual way of the privileged architecture. A new ASID or VMID needs no
fence. A reused ASID needs an ASID action or ALL in its scope, and a reused
VMID needs a VMID action (ALL in scope VS keeps its G-stage walk-cache
entries). A change of MODE needs a shootdown where section 4.5 says so.

The fields used are MODE, ASID (or VMID) and PPN of the three address
translation registers. The following table gives the MODE values that the
block decodes and the addresses that each mode translates. Every other MODE
value is taken as Bare. Both builds decode ``satp`` alike, and the NATIVE
build ignores ``vsatp`` and ``hgatp``.

============  ====  ======  ======  ========  ================================
Register      MODE  Mode    Levels  Largest   Address in range when
                                    leaf
============  ====  ======  ======  ========  ================================
satp, vsatp   0     Bare    0       none      always
satp, vsatp   8     Sv39    3       1 GiB     VA[63:39] all equal VA[38]
satp, vsatp   9     Sv48    4       512 GiB   VA[63:48] all equal VA[47]
satp, vsatp   10    Sv57    5       256 TiB   VA[63:57] all equal VA[56]
hgatp         0     Bare    0       none      always
hgatp         8     Sv39x4  3       1 GiB     GPA[63:41] all zero
hgatp         9     Sv48x4  4       512 GiB   GPA[63:50] all zero
hgatp         10    Sv57x4  5       256 TiB   GPA[63:59] all zero
============  ====  ======  ======  ========  ================================

Every leaf size up to the largest of its mode is supported in both stages.
The root table of an x4 mode is 16 KiB, and bits 1:0 of the ``hgatp`` PPN
are ignored.

For V=0 the block uses ``satp``, mstatus.SUM, mstatus.MXR and menvcfg.ADUE.
For V=1 it uses ``vsatp`` with vsstatus.SUM, the OR of vsstatus.MXR and
mstatus.MXR, and henvcfg.ADUE for the VS-stage, and ``hgatp`` with
mstatus.MXR and menvcfg.ADUE for the G-stage.

A request keeps its sampled context until it is answered, also when its
miss is asked again after a shootdown window (section 8.5). No L1 TLB, L2
TLB or walk-cache entry is written for a request whose sampled context is no
longer the hart's live context at the time of the write. The fields compared
are MODE, ASID and PPN of ``satp`` for V=0, and MODE, ASID and PPN of
``vsatp`` with MODE, VMID and PPN of ``hgatp`` for V=1, each as decoded
above. Such a request is still answered with its own translation or fault,
with one exception: because TLB entries do not hold the root, an L1 or L2
entry that a request of the live context filled under the same ASID or VMID
may give it that entry's translation too, but never that entry's page fault.
A walk that is running when its hart's context changes
goes on, but neither uses nor writes a walk-cache entry from then on, and a
walk asked for a context that is no longer live uses and writes none. The checks see a change of the context inputs at
most 3 cycles after it. When the context changes and then changes back, a
request of the first context may fill again or not, because its page tables
are live once more.

Software that reuses an ASID or VMID for other page tables therefore writes
the new register value first and then requests the shootdown of that ASID
or VMID. Once the shootdown has completed, a request accepted under the old
value can neither return an entry of the old tables from a TLB nor leave one
behind.

4.3 Translation
---------------

Translation follows the RISC-V privileged architecture for the supported
modes. When V=0 and satp is Bare, or when V=1 and both vsatp and hgatp are
Bare, the physical address equals the low 56 bits of the virtual address and
no fault is raised.

Svpbmt, Svnapot and the PMP and PMA checks are not implemented. PTE bits 63
to 54 are reserved and must be zero, otherwise the PTE is invalid. A
non-leaf PTE with D, A or U set is invalid. The following checks are made,
each giving a page fault (or a guest-page fault in the G-stage):

* V clear, or W set without R (invalid PTE)
* a leaf above the last level whose PPN is misaligned for its size
* no leaf found at the last level
* an address out of range for its mode (section 4.2)
* U page accessed in S mode without SUM, every fetch from a U page in S mode,
  or a page without U accessed in U mode (G-stage leaves must have U set)
* missing permission: fetch needs X, load needs R or (X and MXR), an HLVX
  load needs X, store needs W
* A clear, or a store with D clear, while the stage's ADUE bit is clear

When the stage's ADUE bit is set and A (or D for a store) is clear, the
block sets the bits with an AXI AtomicCompare of the 8-byte PTE, comparing
with the value that it read. When the compare fails the walk restarts from
the root. A VS-stage PTE update is a guest write and is checked against the
G-stage as a store. The VS-stage leaf is checked and its A and D bits are
updated before the G-stage translation of the final guest physical address,
so a fault in that update is reported ahead of a fault of the final
address.

The VS-stage (or single-stage) mode checks the virtual address before any
PTE is read. The G-stage mode checks every guest physical address before it
is translated: the virtual address itself when ``vsatp`` is Bare, the
address of each VS-stage PTE, and the guest physical address of the access.
A guest physical address formed by the VS-stage is below 2^56, because
``vsatp`` and every PTE hold a 44-bit PPN, so only an address with ``vsatp``
Bare can fail the Sv57x4 check. A failed G-stage check is a guest-page
fault with the whole 64-bit address in ``tval2`` as stated below, also for
bits 63:59 under Sv57x4.

A PTE read or AtomicCompare that receives SLVERR or DECERR gives an access
fault. Faults are reported with these codes.

=========  ======  ======  ======
Fault      Fetch   Load    Store
=========  ======  ======  ======
Access     1       5       7
Page       12      13      15
Guest      20      21      23
=========  ======  ======  ======

``tval`` is the virtual address of the request, all 64 bits. ``tval2`` is
zero except for guest-page faults. For a guest-page fault on the access
itself, ``tval2`` is the whole 64-bit guest physical address of the access
(with the request's page offset) shifted right by 2, and ``implicit`` is 0.
With ``vsatp`` Bare that address is the virtual address of the request.
For a guest-page fault raised while translating the address of a VS-stage
PTE (reading it or updating its A and D bits), ``tval2`` is the guest
physical address of that PTE shifted right by 2, and ``implicit`` is 1.
``paddr`` is zero when ``fault`` is set.

4.4 Caching
-----------

The block caches leaf translations in the L1 and L2 TLBs and non-leaf PTEs in
the walk caches. Faults are never cached. A translation may be returned from
a cache after software has changed the page tables, until a shootdown that
covers it has completed (section 8). Once the completion record of such a
shootdown is visible in memory, no hart that the request targeted returns
the old translation, including translations from walks that read their PTEs
before the request.

A cached entry keeps the permissions and the A and D state that the walk
saw. A store that hits a writable entry with D clear, and a guest access
whose G-stage permission is missing in a cached entry, are walked again, so
that the fault or the A/D update is made against the current page tables.

The L1 and L2 TLBs hold leaves of every size of section 4.2, 256 TiB
included, in both builds. An entry of a two-stage translation has the size
of the smaller of its two pages. The TLB tag holds VA[58:12] in the HYP
build and VA[56:12] in the NATIVE build. With V=1 and ``vsatp`` Bare the
address is a guest physical address of up to 59 bits under Sv57x4, so two
guest pages that differ only in one bit from 12 to 58 have entries of their
own. Address bits above the tag are never compared. A lookup whose address
is out of range for its modes (section 4.2) never hits and is walked, and
the walk reports the fault.

4.5 Mode changes
----------------

A TLB entry records the page, V, the VMID (V=1), the ASID or G, and for V=1
whether ``vsatp`` was Bare, but not the paged mode that filled it. A V=1
entry filled with ``vsatp`` Bare is used only while ``vsatp`` is Bare, and an
entry filled with ``vsatp`` paged only while it is paged. Translations with
``satp`` Bare, or with ``vsatp`` and ``hgatp`` both Bare, are never cached.
Walk-cache entries do record the mode of their stage, and a nested entry
both modes, so a walk never uses a walk-cache entry of another mode. They
also record the roots of the tables that their walk read: the PPN of
``satp`` for V=0, and for V=1 the PPN of ``vsatp`` with the MODE and PPN of
``hgatp`` in a VS-stage entry, the PPN of ``hgatp`` in a G-stage entry and
both PPNs in a nested entry. A walk uses only entries with its own roots, so
harts that run the same tables share entries, and one ASID or VMID may name
other tables on another hart. A global entry matches any ASID, but only
under the same roots.

After each change of MODE in the following table, software must request a
shootdown that targets the hart and wait for its completion. The rule holds
for each ASID (or VMID) on its own. A shootdown is needed when an ASID is
used under another paged mode than the one it was used under since its last
shootdown, whatever was written to the register in between, so Sv39, then
Bare, then Sv57 under one ASID needs one. ALL with ``every`` serves for
every row.

========================================  ======================================
Change of MODE, for one ASID or VMID      Action of the shootdown
========================================  ======================================
satp, between paged modes                 ASID or ALL, in scope S
vsatp, between paged modes                ASID, VMID or ALL, in scope VS
hgatp, any change of MODE, Bare included  VMID, or ALL in scope VS
satp or vsatp, to or from Bare            none needed
========================================  ======================================

Until the required shootdown has completed on a hart, a request of that hart
under the new mode, whose address is in range for its new modes, may be
answered from an L1 or L2 entry that a walk under the earlier mode filled
and no action has removed since, when the entry has the request's V, VMID,
``vsatp`` Bare state and ASID (or is global), and its page, at its cached
size, holds the request's address. Such an answer is the entry's physical
address, or the page fault that the entry's cached permissions give. A
store to a writable clean page and a missing G-stage permission are walked
again (section 4.4), so they give the outcome of the new mode. Every other
request is answered under the new mode as section 4.4 states.
Global entries survive an ASID action, so a global entry of the earlier mode
stays usable until an action without an ASID removes it.

5. Walks
========

One walker serves every hart and keeps up to 8 walks in flight. The
following table gives the most PTEs that one walk reads from the root to
the leaf, for each pair of modes. V=0 walks read as many as the G Bare
column. AtomicCompares are not counted, and a walk that restarts after a
failed AtomicCompare reads again from the root.

=========  ======  ======  ======  ======
VS-stage   G Bare  Sv39x4  Sv48x4  Sv57x4
=========  ======  ======  ======  ======
Bare       0       3       4       5
Sv39       3       15      19      23
Sv48       4       19      24      29
Sv57       5       23      29      35
=========  ======  ======  ======  ======

Misses of one hart to the same 4 KiB page with
the same context are merged into one walk, in the L1 TLB and in the L2 TLB.
Two misses have the same context when their sampled contexts (section 4.2)
agree in V and in MODE, ASID or VMID and PPN of every address translation
register that the translation uses, so a request accepted after a context
change never waits for a walk of the earlier context, whatever the cycle of
the change.

A walk of one hart also serves another hart whose miss reaches the walker
while the walk is in flight, when the two misses agree in the page, the
access type, the privilege, HLVX and the whole sampled context, its roots
and its SUM, MXR and ADUE bits included. The walk must have met no
shootdown action and no change of its hart's address translation registers
since it began. The other hart then reads no PTE for that miss and takes
the walk's result as its own. A shootdown action other than ADDR that
targets either hart before the result is returned makes the other hart's
L2 TLB ask for the walk again.

With every non-leaf level of both
stages in the walk caches and A and D already set, a two-stage miss finishes
within 96 cycles at 40-cycle memory latency, measured from the walk request
leaving the hart's L2 TLB to the walk result returning to it. The figure
holds for every pair of modes, Sv57 over Sv57x4 included, because such a
walk reads two PTEs whatever the number of levels.

The walk caches are partitioned by VMID as set in the partition registers
(section 7). A partition limits only where a new walk-cache entry is
placed. Every lookup searches every entry, so the partitions may be changed
at any time without a flush.

6. AXI5 manager
===============

6.1 Transactions
----------------

The following table lists every transaction that the block issues.

==================  ====  =======  =====  ======  ======  ========================
Transaction         ID    Size     Len    Cache   QoS     Notes
==================  ====  =======  =====  ======  ======  ========================
PTE read            0-7   8 B      1      1111    0       ID is the walk slot
AtomicCompare       0-7   16 B     1      1111    0       AWATOP 110001
Payload read        8-9   16 B     1-8    1111    15      INCR burst from base
Status vector       8     16 B     2      0011    15      base + 128
Completion record   8     16 B     1      0011    15      base + 160
==================  ====  =======  =====  ======  ======  ========================

Every transaction uses AxPROT 3'b001 and AxLOCK 0, and INCR bursts except
for an AtomicCompare of a PTE in the upper half of its 16-byte window, which
is a WRAP burst as the AXI5 protocol requires for that alignment. A PTE read
has one transaction per walk slot outstanding. The read data of a PTE sits
in the 64-bit lane selected by address bit 3.

An AtomicCompare addresses the 8-byte PTE (AWADDR is the PTE address) and
carries 16 bytes of write data in one beat over the aligned 16-byte window
that holds the PTE. The compare value sits in the PTE's own 8 bytes and the
swap value in the other 8 bytes, and WSTRB covers all 16 bytes. The
subordinate writes the swap value to the PTE only if the PTE equals the
compare value, and returns the original 8 bytes of the PTE in the PTE's lane
of one R beat with RID equal to AWID, and a B response with the same ID.

6.2 Credits and order
---------------------

Ten reads may be outstanding: 8 for the walker and 2 reserved for payload
reads, so walks never delay a shootdown beyond one arbitration. Payload
reads win the AR channel over PTE reads. Up to 4 shootdown writes may be
outstanding on ID 8. The status vector and the completion record of one
request are issued back to back on ID 8 without waiting for the first B
response. The port therefore requires the interconnect to provide the AXI5
Ordered_Write_Observation property: a write that is observed implies that
every earlier write with the same ID is observed too. Software that sees
the completion record therefore sees the status vector.

Responses to different IDs may return in any order. Read data of one burst
must return in order.

7. Registers
============

7.1 Map
-------

The APB4 port has 16-bit byte addresses and 32-bit data. A read of a global
register samples the register in its first access cycle, with PREADY low,
and returns the value with PREADY high in the next cycle. The following
table gives the wait states of an access.

=================================  =====  =====
Address                            Read   Write
=================================  =====  =====
Global register                    1      0
Command page of a present hart     2      2
Any other address                  1      0
=================================  =====  =====

An access to an unmapped address, a write to a read-only global register, or
a refused doorbell completes with PSLVERR. Writes to the read-only words of a
command page are ignored, and DOORBELL reads as zero. The other words of a
present hart's command page are unmapped and take the command page's wait
states. PSTRB is honoured byte by byte on writes. The following table lists
the global registers.

=============  ===================  ======  ====================================
Offset         Name                 Access  Fields
=============  ===================  ======  ====================================
0x000          ID                   RO      0x50544C42
0x004          BUILD                RO      [0] HYP build, [1] Sv57, [2]
                                            Sv57x4, [15:8] NUM_HARTS, [18:16]
                                            cluster number, [27:24] minor
                                            version, [31:28] major version
0x008          ONLINE               RW      bit h: hart h online. Reset: every
                                            hart present is online. Bits of
                                            absent harts read as zero and
                                            ignore writes
0x00C          SD_TIMEOUT           RW      shootdown timeout in cycles, 0
                                            disables it. Reset 0x0001_0000
0x010          ERR_STATUS           RO      [4:0] log entries, [15:8] lost
                                            entries (saturating), [16] irq
0x014          ERR_LO               RO      bits 31:0 of the oldest entry
0x018          ERR_HI               RO      bits 63:32 of the oldest entry.
                                            Reading pops the entry
0x01C          ERR_CLEAR            WO      [0] clears the lost-entry count,
                                            reads as zero
0x040 + 16*i   PART_CTRL[i]         RW      [31] valid, [13:0] VMID. Reset 0
0x044 + 16*i   PART_VS[i]           RW      VS walk-cache entry mask
0x048 + 16*i   PART_G[i]            RW      G walk-cache entry mask
0x04C + 16*i   PART_NEST[i]         RW      [15:0] nested walk-cache mask
0x080          PART_VS_DEFAULT      RW      Reset 0xFFFF_FFFF
0x084          PART_G_DEFAULT       RW      Reset 0xFFFF_FFFF
0x088          PART_NEST_DEFAULT    RW      [15:0], reset 0xFFFF
0x100 + 16*n   CNT_SEL[n]           RW      [4:0] event, [11:8] hart, [12] sum
                                            over the cluster. Reset 0
0x104 + 16*n   CNT_LO[n]            RO      bits 31:0 of counter n. Reading
                                            latches bits 47:32 into CNT_HI
0x108 + 16*n   CNT_HI[n]            RO      [15:0] bits 47:32 latched by the
                                            last CNT_LO read of any counter
0x180          CNT_CTRL             RW      [0] freeze every counter, [1] clear
                                            every counter (reads 0). Reset 0
0x1000 + 64*h  command page of h    RW      Section 7.2
=============  ===================  ======  ====================================

Release 1.1 reads major version 1 and minor version 1. BUILD[2:0] reads
3'b111 in the HYP build and 3'b010 in the NATIVE build. Release 1.0 read
minor version 0 and zero in bits 2:1 of both builds.

There are four partitions (i = 0 to 3). A walk of a VMID that matches a
valid partition places new walk-cache entries only in the entries that the
partition's masks select, and any other walk uses the default masks. A
mask of zero falls back to the default mask. In the NATIVE build PART_G and
PART_NEST read as zero and ignore writes, and PART_G_DEFAULT and
PART_NEST_DEFAULT keep their values and take writes, with no effect.

For shootdown entries the hart field holds the initiating hart.

The error log holds 16 entries of 64 bits. An entry that arrives while the
log is full is dropped and counted as lost. ERR_LO and ERR_HI read as zero
while the log is empty. A read of ERR_HI pops the entry whose upper word it
returns, once, and pops nothing when the log was empty in its first access
cycle. ``irq_o`` is high while the log is not empty. The entry format is:
bits [63:60] kind, [59:56] hart, [55:0] detail.

=====  ===================  ===================================================
Kind   Event                Detail
=====  ===================  ===================================================
1      L1 parity error      [0] DTLB, [15:8] entry
2      L1 multiple hit      [0] DTLB, [15:8] entry
3      L2 parity error      [0] superpage array, [15:8] set, [19:16] way
4      Shootdown timeout    [15:0] sequence number, [20:16] slot, [31:24]
                            clusters with timed-out targets
5      Malformed action     [15:0] sequence number, [20:16] slot
6      Payload read error   [15:0] sequence number, [20:16] slot
7      Write error          [15:0] sequence number, [20:16] slot
8      Late ACK             [15:0] sequence number, [16] tracker, [19:17]
                            sending cluster, [21:20] reason: 0 before the
                            cluster's HELLO_ACK, 1 no tracker held, 2 other
                            sequence number, 3 tracker of a timed-out
                            request
9      L2 multiple hit      First two hits in way order: [0] superpage array,
                            [15:8] set, [19:16] way of the first, [32]
                            superpage array, [47:40] set, [51:48] way of the
                            second
=====  ===================  ===================================================

The hart field of kinds 1, 2, 3 and 9 holds the hart whose TLB reported the
error. A parity error is reported by every L1 lookup, L2 lookup, fill, probe
and sweep that reads the entry, and the entry is invalidated. An L2 lookup
that finds a parity error in any way it reads misses and walks, even when
another way hits. Two hits in one L1 lookup, or in one L2 lookup across both
arrays, invalidate every entry that hit, and the request misses. An L2 operation that finds both a parity error
and two hits reports the parity error. Each array of a hart reports at most
one error per cycle. A report that meets an earlier report of the same array
still waiting for the log is dropped and counted as lost, as is a report that
meets a full log. The lost-entry count adds every dropped report, up to 255.
The probes of an ADDR action visit the pages of its range in ascending
order, starting with its first page, so parity errors that it finds in
different sets of one array are reported in that order.

Event counters
^^^^^^^^^^^^^^

There are eight 48-bit event counters (n = 0 to 7). CNT_SEL[n] selects the
event that counter n counts. For an event counted per hart, the counter
counts the events of the hart in CNT_SEL[11:8], or of every hart of the
cluster when CNT_SEL[12] is set. A hart number of NUM_HARTS or above counts
nothing. With CNT_SEL[12] set the hart field is ignored. Events counted per
cluster ignore both fields. Event 0 counts nothing, and so does an event
number above 21. A counter wraps to zero after 2^48 - 1.

A 48-bit counter is read with CNT_LO[n] and then CNT_HI[n]. The CNT_LO read
latches the upper 16 bits of the same counter in the cycle that it samples
the lower bits, so the pair is consistent even while the counter runs.
CNT_HI returns the latch, whatever n is. Writing CNT_CTRL[1] clears every
counter and the latch. While CNT_CTRL[0] is set no counter changes. A write
with both bits set clears every counter and leaves them frozen. An event
is counted between 4 and 9 cycles after it occurs, so events that occurred
within 9 cycles before a write of CNT_CTRL may be counted on either side of
it. Changing CNT_SEL[n] takes effect for events from the same point. The following table lists the events. "Hart"
marks events counted per hart. The last column gives the most events that
one hart, or the cluster, can add in one cycle, with N the number of harts.

=====  =============  =======  ===============================================  =====
Event  Name           Counted  Counted when                                     Most
=====  =============  =======  ===============================================  =====
1      ITLB_LOOKUP    Hart     the ITLB port accepts a request                  1
2      ITLB_MISS      Hart     the ITLB sends a miss to the L2 slice            1
3      DTLB_LOOKUP    Hart     the DTLB port accepts a request                  1
4      DTLB_MISS      Hart     the DTLB sends a miss to the L2 slice            1
5      L2_LOOKUP      Hart     the L2 slice looks up a miss from either L1      1
6      L2_MISS        Hart     an L2 lookup is not answered from the arrays     1
7      MERGED_MISS    Hart     an L2 miss joins a miss already waiting for a    1
                               walk of the same page
8      WALK           Hart     the walker accepts a walk request of the slice   1
9      WALK_CYCLES    Cluster  each cycle, by the number of walks accepted by   3N+9
                               the walker whose result the slice has not yet
                               taken
10     WALK_RESTART   Cluster  a walk restarts after a failed A/D update         1
11     STALE_FILL     Hart     the slice retires a miss that a shootdown made   1
                               stale, when its walk result arrives or, for a
                               walk not yet asked for, on its own
12     SD_REQUEST     Cluster  the cluster dispatches a request with a local    1
                               target to its harts and walker
13     SD_ACTION      Hart     an action is dispatched to the hart's agent      1
                               while the hart is online
14     HOLD_CYCLES    Hart     each cycle the agent holds the hart's TLBs       1
15     PURGED         Hart     an action removes a valid ITLB, DTLB or L2       2384
                               entry, once per entry
16     OVERPURGED     Hart     a purged entry is an overpurge (section 8.2)     2384
17     ARRAY_ERROR    Hart     the ITLB, DTLB or L2 slice reports an error of   3
                               kind 1, 2, 3 or 9
18     SD_TIMEOUT     Cluster  a request times out                              1
19     ACK_DROPPED    Cluster  an acknowledgement from another cluster matches  1
                               no live request and is dropped
20     CYCLES         Cluster  every cycle                                      1
21     WALK_STALE     Hart     the walker answers a walk request of the slice   1
                               as stale without walking it
=====  =============  =======  ===============================================  =====

An L2 lookup is made for every miss that an L1 TLB sends, so L2_LOOKUP
equals the sum of ITLB_MISS and DTLB_MISS. An L2 miss either joins a
waiting miss or takes a free miss entry of its own. PURGED does not count
entries removed by a parity error, a multiple hit, a fill that replaces a
copy of its page, or the flush of a hart that goes offline. ACK_DROPPED
counts every ACK that section 9.3 drops and logs as kind 8. WALK counts
every request that the walker accepts, stale ones included, so WALK_STALE
never exceeds WALK.

7.2 Command pages
-----------------

Each hart has a command page of nine words. The following table lists them.

======  ============  ======  =================================================
Offset  Name          Access  Fields
======  ============  ======  =================================================
0x00    PAYLOAD_LO    RW      [31:8] payload base bits 31:8
0x04    PAYLOAD_HI    RW      [23:0] payload base bits 55:32
0x08    TARGET0       RW      target mask bits 31:0
0x0C    TARGET1       RW      target mask bits 63:32
0x10    TARGET2       RW      target mask bits 95:64
0x14    TARGET3       RW      target mask bits 127:96
0x18    DOORBELL      WO      [3:0] action count, 1 to 8. A write without
                              PSTRB[0] gives an action count of 0
0x1C    STATUS        RO      [15:0] sequence number of the last accepted
                              doorbell, [18:16] reason of the last refused
                              doorbell, kept when later doorbells are
                              accepted, [19] write error seen
0x20    WERR          RO      [15:0] sequence number of the last request
                              whose status or completion write failed, [16]
                              valid. Reading clears [16] and STATUS[19]
======  ============  ======  =================================================

Bit ``16 * c + h`` of the target mask selects hart ``h`` of cluster ``c``.
A write to DOORBELL takes a snapshot of the page into one of 32 request
slots shared by the cluster and gives the request the next sequence number
of the cluster. The first request after reset gets 1, and the number wraps
from 0xFFFF to 1. Software may rewrite the page, including the payload
base, as soon as the doorbell write has completed. The doorbell is refused
with PSLVERR, and nothing else changes, for the reasons in the following
table.

======  ========================================================
Reason  Meaning
======  ========================================================
1       Every request slot is in use
2       Action count of 0 or more than 8
3       A target bit of the own cluster names a hart >= N
======  ========================================================

When several reasons apply, reason 2 is reported before 3, and 3 before 1.

8. Shootdown
============

8.1 Payload
-----------

The payload is a table of 1 to 8 actions of 16 bytes at the payload base,
which must be aligned to 256 bytes. Action ``i`` is at base + 16 * i. The
following table gives the fields of an action, with bits numbered from the
least significant bit of its first byte.

=========  ===========  ========================================================
Bits       Field        Meaning
=========  ===========  ========================================================
2:0        kind         0 ADDR, 1 ASID, 2 GPA, 3 VMID, 4 ALL
3          scope_vs     0 scope S (V=0 entries), 1 scope VS (V=1 entries)
4          use_asid     ADDR only: restrict to the ASID
5          every        GPA: every VMID. ALL: every entry of every scope
25:16      pages        ADDR and GPA: number of 4 KiB pages, 1 to 512
47:32      asid         ASID
61:48      vmid         VMID (scope VS, GPA, VMID, ALL in scope VS)
127:64     address      ADDR: virtual address. GPA: guest physical address.
                        Bits 11:0 are ignored
=========  ===========  ========================================================

Other bits are ignored. An action with a kind above 4, or an ADDR or GPA
action with a page count of 0 or above 512, is malformed. In the NATIVE
build GPA, VMID and every action in scope VS are malformed too. A malformed
action is executed as ALL with ``every`` set, logged once per request, and
flagged in the completion record. When the payload read receives an error
response, the request executes as one ALL action with ``every`` set on every
target, is logged, and is flagged.

8.2 Coverage
------------

An action removes every cached entry that it covers, in the L1 and L2 TLBs of
each targeted hart and in the walk caches. A TLB entry is covered when its
page, at the size of the leaf PTE that created it, overlaps the action's
range and the entry matches the action's context. A 4 KiB action therefore
removes a 2 MiB or 1 GiB entry that contains it, and a range that straddles
two superpages removes both. The page numbers compared are those of the TLB
tag (section 4.4): bits 58:12 of the action's address in the HYP build and
bits 56:12 in the NATIVE build, for ADDR and GPA actions alike. Higher
address bits are ignored, and a range that passes the highest page number
goes on at page 0.

An action carries no mode, and one hart can hold entries of several modes,
so every entry is compared on the same bits whatever its mode. An entry
holds the address bits of the request that filled it, sign extended from
the top bit of its VS-stage or single-stage mode, or zero above the guest
physical address when ``vsatp`` is Bare. Software passes an address that is
valid in the mode of the entries to be removed, as the privileged
architecture requires of the operands of SFENCE.VMA, HFENCE.VVMA and
HFENCE.GVMA. An address that is not, such as an Sv39 address whose bits
63:39 are not all equal, names other pages and can leave those entries in
place. The following table gives the context rules.

=====  ========================================================================
Kind   Covered entries
=====  ========================================================================
ADDR   Scope S: V=0 entries. Scope VS: V=1 entries of the VMID. Pages that
       overlap [address, address + 4 KiB * pages). With ``use_asid``, global
       entries and entries of other ASIDs are kept.
ASID   Scope S: non-global V=0 entries of the ASID. Scope VS: non-global V=1
       entries of the VMID and ASID. Walk-cache entries of that ASID too.
GPA    V=1 entries whose G-stage page overlaps the guest physical range, of
       the VMID or of every VMID with ``every``, and nested walk-cache entries
       of that VMID.
VMID   Every V=1 entry and walk-cache entry of the VMID.
ALL    With ``every``: every entry. Scope S: every V=0 entry. Scope VS: every
       V=1 entry of the VMID. Walk-cache entries of the same scope too.
=====  ========================================================================

The walk caches hold non-leaf entries only. The following table gives the
walk-cache entries that each action removes, whatever roots they hold and
whichever hart's walk filled them, so an action also removes covered entries
that harts outside its targets use. Global entries are kept by ASID actions.

=========  ===================================================================
Kind       Walk-cache entries removed
=========  ===================================================================
ADDR       None
ASID       Scope S: V=0 entries of the ASID. Scope VS: V=1 and nested entries
           of the VMID and ASID
GPA        Nested entries of the VMID, whatever the range, or every nested
           entry with ``every``
VMID       V=1, G-stage and nested entries of the VMID
ALL        Scope S: every V=0 entry. Scope VS: V=1 and nested entries of the
           VMID. With ``every``: every entry
=========  ===================================================================

ADDR and GPA actions remove leaf translations only, and keep non-leaf
walk-cache entries. Software that changes a non-leaf PTE must follow it with
an ASID, VMID or ALL action, as the privileged architecture requires a
fence without an address in that case.

The block may also remove whole entries that are not covered (an
overpurge). An overpurge never leaves part of an entry behind. Two kinds of
entry do not hold the page that the coverage rule needs:

* A fragment is an entry smaller than the translation it caches: a combined
  two-stage entry smaller than its VS-stage page, or a 1 GiB piece of a leaf
  larger than 1 GiB in the L2 TLB. It does not hold the size of its VS-stage
  page. Every ADDR action removes every fragment of its scope (in the L2 TLB
  of every VMID, and with ``use_asid`` of every ASID except global entries).
* A V=1 entry holds a 4-bit hash of the 2 MiB guest frame of its page, not
  the page. A GPA action removes every V=1 entry whose hash matches that of
  the first or the last page of the range, and every V=1 entry whose G-stage
  page is larger than the entry or larger than 2 MiB (in the L2 TLB of every
  VMID).

An entry removed by an action is counted as overpurged exactly when it is a
fragment removed by an ADDR action, or a V=1 entry removed by a GPA action.
This holds whether or not the entry's own page overlaps the range, because
the hardware cannot decide coverage for these entries. OVERPURGED is
therefore an upper bound of the entries removed without being covered, and
it is exact for software that knows which of its translations are fragments.
Every other removal by an action is of a covered entry and is not counted as
overpurged. PURGED and OVERPURGED count TLB entries only, never walk-cache
entries.

8.3 Request life
----------------

A request is processed in these steps:

1. The doorbell takes a slot and a sequence number.
2. The payload is read in one burst and decoded.
3. The request is dispatched. Requests of the cluster are dispatched one at
   a time in doorbell order. The local targets are the bits of the cluster's
   own harts in the target mask. A local target that is offline when the
   request is dispatched is skipped. Targets in other clusters are sent over
   the inter-cluster link.
4. Each targeted hart applies the actions and acknowledges. The walker
   applies the actions of every request that has any local target.
5. When every target has acknowledged or timed out, and the walker has
   applied the request, the status vector is written and then the
   completion record.
6. The slot is freed when the completion record's write response returns,
   or later if the inter-cluster link is still reading actions of the
   request for a REQ (see below).

The status vector holds 2 bits per target, for target bit ``t`` at bits
``2t+1:2t`` of the 32 bytes at base + 128. The completion record is 16 bytes
at base + 160.

=======  =======================================================================
Value    Target status
=======  =======================================================================
0        Not targeted
1        Done
2        Skipped, because the hart was offline
3        Timed out
=======  =======================================================================

=========  ====================================================================
Bits       Completion record field
=========  ====================================================================
15:0       Sequence number
16         Valid, always 1
17         An action was malformed and executed as ALL (0 when the
           payload read failed)
18         The payload read failed
39:32      Number of targets done
47:40      Number of targets skipped
55:48      Number of targets timed out
=========  ====================================================================

Other bits are zero. A request whose target mask is empty completes with an
all-zero status vector. Software detects completion by polling the valid bit
of the completion record, which it must clear before ringing the doorbell.

A REQ that has started is always sent in full, even when its request times
out meanwhile. A request can therefore complete while the link still reads
actions of one of its REQs, typically a timed-out request whose REQ waits for
link credits. The slot holds those actions, so it is freed only once the
link has read the last one, which can be any time after the completion
record. Until then the slot is in use, and a doorbell that finds no other
slot free is refused with reason 1 (section 7.2). The link sends one REQ at
a time, so at most one slot is held in this way.

8.4 Timeouts and errors
-----------------------

A per-request timer starts at dispatch. A request falls due when its timer
reaches SD_TIMEOUT. Every target that has not acknowledged is then marked
timed out, an error log entry is written, and the request completes. The
slots are checked in turn, once every 32 cycles. A slot is timed out only
while the distributor has room to log it, and each completion holds room
from its start to its second write response, so a slot that falls due while
several requests are completing can be passed and checked again 32 cycles
later. A timeout takes effect within 35 cycles of falling due while at most
two other requests are completing and no other entry is being logged. When n
requests fall due within 32 cycles of each other and no other request
completes meanwhile, each takes effect within 35 cycles of falling due or
within 40 cycles after the second write response of the (n-1)th of them to
complete, whichever is later. The status vector and completion record follow
as for any other completion, and with the AXI write channels idle the
completion record is written by SD_TIMEOUT + 40 cycles after dispatch. A new
SD_TIMEOUT value applies to requests already dispatched, and one that has
waited longer falls due at the write. A request that times out sends none of
its REQs that are still waiting (section 9.3), and a later acknowledgement
for it is ignored. With SD_TIMEOUT at 0, a request with a target in a
cluster that never answers never completes.

An error response on the status vector or completion record write is
logged, raises the interrupt, and is shown in the initiating hart's STATUS
and WERR words. A request logs one entry however many of its writes fail.
The slot is freed all the same.

8.5 Effect on the harts
-----------------------

A targeted hart stops accepting translation requests while it applies a
request (a quiesce window), then resumes. Requests already accepted are not
lost. A miss that was outstanding when the window opened is asked again
afterwards. A walk in flight when the window opens goes on when every action
of the window is an ADDR action. Its result is kept if it reaches the hart's
L2 TLB after the window and no action of the window, in the walk's scope and
VMID and with ``use_asid`` in its ASID, has a range that overlaps the
result's page at the result's page size. The miss that is asked again then
finds it in the L2 TLB. When an action of the window overlaps the walk's
page at some page size, a fault and a fragment (section 8.2) of that walk are
discarded too, whatever their size, and the miss is walked again. The window
closes only after the walker has applied every
request of the window, because a walk started earlier could otherwise read
a walk-cache entry that the walker has yet to remove. A window stops
admitting requests on a request boundary. The hold lasts about 15 cycles for a request with one ADDR
action, and about 270 cycles for one that needs a sweep of the L2 TLB.
Requests that arrive while a window is open join it for up to 64 cycles. A
hart with a miss that a stream of shootdowns has already sent back twice,
or with a request that two windows have already delayed, opens its next
window only after that miss or request has been answered, which bounds the
delay of any request by one walk after its second window.

8.6 Latency
-----------

At 40-cycle memory latency, with idle targets, a request with one single-page
ADDR action to every hart of the cluster issues its completion write within
40 cycles of the last payload beat, and a request with one ASID action within
400 cycles. One such single-page request to every hart every 2,000 cycles
costs at most 3% of the aggregate translation throughput of the cluster. A
request queued behind others waits for their windows in each hart, up to 64
cycles for joining plus the hold of each earlier request.

8.7 Offline and online harts
----------------------------

Clearing a hart's bit in ONLINE takes the hart offline. The hart finishes
the action it is applying, stops accepting requests, completes every request
it has accepted, and then clears its TLBs. Its ports may still accept a
request in the two cycles after the access cycle of the ONLINE write, and
none later. Its misses keep walking in this phase, so that every accepted
request is answered. A request that the hart had applied in full when it
started going offline is acknowledged as done. Requests dispatched to it
meanwhile are acknowledged as skipped once its TLBs are clear and the walker
has applied them. From then on the hart is skipped and accepts no request. A
bit set again while the hart is going offline takes effect after its TLBs
are clear.

Setting the bit again makes the hart a target of later requests. Its ports
open once the walker has applied every request dispatched before that
moment, so the hart comes back with empty TLBs and cannot use a walk-cache
entry that an earlier request covered. A request dispatched while the
hart's state is changing either includes the hart (status 1) or skips it
(status 2), and in both cases the hart returns no translation that the
request covered once its completion is visible.

9. Inter-cluster links
======================

9.1 Link
--------

Each cluster has one transmit and one receive link to a chip fabric outside
the block. A link carries one 64-bit flit per cycle with a virtual channel
bit (0 REQ, 1 ACK) and head and tail marks. Flow control is by credits per
virtual channel. The receiver of each link holds 4 flits per virtual
channel, and the transmitter starts with 4 credits per virtual channel after
reset. A one-cycle pulse on a credit line returns one credit of that virtual
channel. The following table lists the link signals.

=================  =====  =====  ============================================
Signal             Dir    Width  Description
=================  =====  =====  ============================================
xc_tx_valid_o      out    1      Flit valid, only with a credit of its VC
xc_tx_flit_o       out    64     Flit
xc_tx_vc_o         out    1      Virtual channel, 0 REQ, 1 ACK
xc_tx_head_o       out    1      First flit of a message
xc_tx_tail_o       out    1      Last flit of a message
xc_tx_credit_i     in     2      Credit returned, bit per VC
xc_rx_valid_i      in     1      Flit valid
xc_rx_flit_i       in     64     Flit
xc_rx_vc_i         in     1      Virtual channel
xc_rx_head_i       in     1      First flit of a message
xc_rx_tail_i       in     1      Last flit of a message
xc_rx_credit_o     out    2      Credit returned, bit per VC
=================  =====  =====  ============================================

The fabric must deliver the messages from one cluster to another on one
virtual channel in the order they were sent, and the flits of one message
without flits of another message of that virtual channel in between. Flits
of the two virtual channels may interleave, also within a message. It must
reset its port of a cluster together with the cluster. Flits toward a cluster
in reset are dropped, and flits already taken from a cluster before its reset
are delivered. The link outputs come from registers, and a flit is sent in
every cycle that has one ready and a credit for it.

9.2 Messages
------------

Every message starts with a head flit whose low 10 bits give the message
type, the source cluster and the destination cluster. The following table
lists the messages.

===========  ===  =====================================================
Message      VC   Flits
===========  ===  =====================================================
REQ          0    Head, then two flits per action (1 to 8 actions)
HELLO        0    Head only
ACK          1    Head only
HELLO_ACK    1    Head only
===========  ===  =====================================================

The head flit fields are given in the following table. Bits not listed are
zero.

=======  ==============  ====================================================
Bits     Message         Field
=======  ==============  ====================================================
3:0      every           Type: 1 REQ, 2 ACK, 3 HELLO, 4 HELLO_ACK
6:4      every           Source cluster
9:7      every           Destination cluster
10       REQ, ACK        Tracker of the initiating cluster, 0 or 1
26:11    REQ, ACK        Sequence number of the request in its own cluster
14:11    HELLO           Link generation of the sender (section 9.5)
14:11    HELLO_ACK       Link generation of the HELLO answered
30:27    REQ             Action count, 1 to 8
34:31    REQ             Initiating hart
50:35    REQ             Targeted harts of the destination cluster
58:27    ACK             Status of each hart h of the sending cluster at
                         bits 2h+28:2h+27: 0 not targeted, 1 done,
                         2 skipped
=======  ==============  ====================================================

Action ``i`` of a REQ travels in flits ``2i + 1`` (bits 63:0 of the action)
and ``2i + 2`` (bits 127:64), in the payload format of section 8.1. An action
that the initiating cluster found malformed travels as the ALL action with
``every`` set that replaced it.

A receiver drops a message whose destination is not its own cluster, whose
source is its own cluster, whose type is unknown or sent on the other virtual
channel, or whose flit count does not match its head (a one-flit message
without its tail mark, a REQ whose tail comes early or late). It also drops
a REQ whose action count is 0 or above 8. Nothing of a dropped message takes
effect. A REQ whose context is still in use is not dropped. It waits at the
head of the REQ channel until the context is free (section 9.4). A head flit in the middle of a
message drops the partial message and starts a new one.

9.3 Initiating cluster
----------------------

A cluster holds 2 trackers for each other cluster. A REQ is sent only when
a tracker for its destination is free, and the tracker is held until the
ACK with the same tracker and sequence number arrives (section 9.5 gives
what HELLO does to it). Local dispatch never waits for the link, and REQs
to different destinations are sent independently, so a silent cluster holds
up only requests to itself. Destinations take turns for the link, and the
requests waiting for one destination are sent in doorbell order. An ACK
channel flit wins the transmit link over a REQ channel flit in every cycle
in which it has a credit, also between the flits of one REQ, so ACKs never
wait for REQ credits. On an
idle link a REQ head is on the link 9 cycles after its request is handed off
for dispatch, and its actions follow at one flit per cycle while credits
last.

When a request times out (section 8.4), its REQs not yet sent are
cancelled. A tracker that is still waiting for the ACK of a timed-out
request stays held, so an ACK that arrives late is never taken for a newer
request. A timeout that cancels a REQ waiting to be sent again after a HELLO
(section 9.5) frees its tracker at once, because its destination has lost
the REQ or already holds a copy that it will acknowledge with the old
sequence number. An ACK that matches no held tracker, or whose sequence number
differs from the tracker's, is dropped and logged. An ACK on the tracker of a
timed-out request frees that tracker, whatever its sequence number, and is
logged too, because the request's own ACK may never come (section 9.5). The log entry is
kind 8 of section 7.1, and each dropped ACK also pulses the late-ACK event.

9.4 Receiving cluster
---------------------

A cluster keeps 2 remote-origin contexts for each other cluster, one per
tracker. A context is freed when its ACK is queued for sending, or
suppressed (section 9.5). Outside resets every REQ finds its context free,
because a tracker is reused only after the ACK that followed the context's
release. After a reset a REQ can find its context in use (section 9.5). It
then waits at the head of the REQ channel, and the channel takes no other
flit, until the context is free. Context release waits only on the
cluster's own harts and walker and on room in the ACK queue.
The context of tracker ``t`` of cluster ``c`` is ``2p + t``, where ``p`` is
``c``, less one when ``c`` is above the own cluster number. A remote-origin
request is dispatched in the cluster's one dispatch order, taking turns with
local-origin requests, so every hart of the cluster sees the requests of one
origin in the order they were sent. Offline harts are skipped as for a local
request. One ACK is sent once every targeted hart has acknowledged and the
cluster's walker has applied the request. Its status field gives 1 for each
targeted hart that acknowledged, 2 for each targeted hart that was skipped,
and 0 for every other hart, including a targeted hart number that the
cluster does not have.

9.5 Reset of one cluster
------------------------

A cluster can be reset alone, by ``rst_ni``, while the other clusters run.
The fabric drops flits toward a cluster in reset and delivers flits already
taken from it. Each cluster keeps a 4-bit link generation through the
cluster reset (section 2), so each life of a cluster after a reset has its
own number, and a HELLO_ACK meant for an earlier life is recognized.

After reset a cluster sends one HELLO to every other cluster on the REQ
channel, carrying its generation. The first HELLO is on the link no later
than 16 cycles after the block leaves reset. Until a HELLO_ACK from a cluster arrives
that carries its current generation, it sends that cluster no REQ and
ignores that cluster's ACKs, which are logged as late. A HELLO_ACK of any
other generation is ignored. Requests to a cluster that never answers wait
for its HELLO_ACK and time out.

A receiver handles a HELLO in its place in the REQ channel, after every REQ
that the sender sent before its reset and before every REQ that it sends
afterwards. Handling a HELLO from cluster ``c`` does the following.

1. The contexts of ``c`` that have not been offered for dispatch are
   dropped. The cluster offers one remote-origin context at a time and does
   not withdraw an offer, so a context already offered is dispatched even
   when the dispatch waits behind busy harts. It finishes on the local harts
   and the walker, as does a context already dispatched, and the ACK of
   each is suppressed.
2. HELLO_ACK, carrying the HELLO's generation, is sent on the ACK channel
   once every context of ``c`` is free. It follows every ACK sent to ``c``
   before, so ``c`` has passed every ACK of its earlier life when it takes
   the HELLO_ACK. Several HELLOs of ``c`` that wait together are answered
   by one HELLO_ACK with the latest generation.
3. Every REQ to ``c`` that still waits for its ACK is sent again, in
   doorbell order, with the same tracker and sequence number, because ``c``
   may have lost it in its reset. An ACK that arrives before the copy is
   sent resolves the request and cancels the copy. The trackers toward
   ``c`` of timed-out requests are freed.
4. When the receiver itself still waits for the HELLO_ACK of ``c``, it sends
   ``c`` its HELLO again, with its current generation, because its first
   HELLO may have been dropped while ``c`` was in reset. This HELLO
   leaves before any REQ to ``c`` that has not started, even when the
   HELLO_ACK of ``c`` arrives first, because a REQ ahead of it would be
   dropped with the contexts of item 1 and never sent again.

A HELLO at the head of the REQ channel waits only for the ACK channel flits
that the receive buffer held when the HELLO reached the head, at most 4, and
for the distributor to take the result of the last of them. From then on it
goes first, and later ACK channel flits and the next REQ that the cluster
would send wait until it has been handled. However busy the ACK channel is,
a HELLO is handled no later than 64 cycles after it reaches the head of the
REQ channel, plus one cycle for each timeout of a request of the receiving
cluster in that time. Because the fabric delivers the two virtual channels
in any order, the HELLO_ACK of the sender can be taken after the sender's
HELLO, which is then answered by one more HELLO (item 4). A request that
times out in the cycle in which a HELLO of its destination is handled is
treated as timed out before the HELLO, so its REQ is not sent again and its
tracker is freed.

No target is marked skipped for a reset alone. A request completes from its
ACK as usual. Because of the copies sent again, a cluster can receive the
same REQ twice, once before and once after it handles the HELLO, or the REQ
of a request that has already timed out at its sender. The copy then waits
for its context as in section 9.4 and is applied a second time, which has
no effect on the TLBs beyond the first, and its ACK, whose sequence number
no longer matches a tracker, is dropped and logged as late. Every wait for a
context ends in bounded time, because the request that holds the context
finishes on the local harts and its ACK leaves on the ACK channel, which
never waits on the REQ channel.

Every request of the initiating cluster completes exactly once, with one
status per target. A HELLO must be handled by every other cluster before
its sender has been reset 15 more times.

9.6 Limits of the reset rules
-----------------------------

The following cases are not supported. The outcome of each is undefined,
and a request can complete with a status taken from an ACK of another
request.

- A cold reset of one cluster while the other clusters run. The generation
  restarts from 0, so a HELLO_ACK of an earlier life can carry the current
  generation.
- A cluster reset 16 or more times before every other cluster has handled
  the first of those HELLOs. The generation wraps in the same way.

10. Ordering and concurrency
============================

The following table states the outcome wherever requests can meet on one
address or resource.

========================================  ======================================
Case                                      Outcome
========================================  ======================================
Two requests of one TLB to one page       Merged into one walk. Responses by
                                          tag, in any order
A hit and a miss of one TLB               The hit may answer first
Translation and shootdown of one page     A request answered before the
                                          completion record is visible may
                                          return the old or the new
                                          translation. After it, only the new
Two doorbells                             Serialized by the APB port, each
                                          with its own slot and number
Requests with overlapping targets         Applied by every hart in dispatch
                                          order. Completion records may be
                                          written in any order
A request that targets its initiator      Handled like any other target
Payload base rewritten after doorbell     No effect on the accepted request
AtomicCompare and another PTE writer      The compare fails and the walk
                                          restarts, or the update lands first
                                          and the other write follows
ONLINE changed during a request           The hart is done or skipped
                                          (section 8.7)
Partition changed during walks            Affects later walk-cache fills only
Context changed with misses in flight     Misses keep their sampled context,
                                          MODE included, and are answered
                                          with it. They fill nothing once the
                                          context is no longer live (section
                                          4.2)
Context changed, then a shootdown of the  Misses of the old context are
reused ASID or VMID, misses of the old    answered with its translation or
context in flight                         fault. After completion no entry of
                                          the old tables is hit or written
satp or vsatp changed to or from Bare     Requests accepted after the change
                                          use the new mode. No shootdown is
                                          needed
Paged mode of satp or vsatp changed       Until the shootdown of section 4.5
                                          completes, a request may be
                                          answered from an entry of the
                                          earlier mode with the same tags
hgatp MODE changed                        As for a paged mode of satp
One action, entries of several modes      Every entry is compared on the tag
                                          bits, whatever its mode (section
                                          8.2)
Error log full                            The entry is dropped and counted
========================================  ======================================
