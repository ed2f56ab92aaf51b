# porthole-tlb

porthole-tlb is the address translation and TLB shootdown subsystem of one
RISC-V cluster of up to 16 harts. Each hart has an ITLB, a DTLB and an L2 TLB
slice. One page-table walker with walk caches serves the cluster over an AXI5
port, and a shootdown fabric lets any hart purge the TLBs of any set of harts
without interrupting them.

```
               hart 0 .. hart N-1
        ITLB port   DTLB port   context
            |           |          |
     +------v-----+ +---v-------+  |       +--------------+
     | pt_l1tlb   | | pt_l1tlb  |<-+-------| pt_sd_agent  |<----+
     | ITLB 32    | | DTLB 48   |          | quiesce,     |     |
     +------+-----+ +---+-------+          | purge, ack   |     |
            |  misses   |                  +------+-------+     |
          +-v-----------v-+                       |             |
          |   pt_l2tlb    |<----------------------+             |
          |  2,304 entries|                                     |
          +-------+-------+                                     |
                  | walks (one port per hart)                   |
          +-------v--------------+     +-------------+   +------+------+
          | pt_walker + pt_pwc   |<----| pt_sd_dist  |<--| pt_sd_init  |
          | 8 walks, walk caches |purge| dispatch,   |   | cmd pages,  |
          +-------+--------------+     | acks, status|   | 32 slots    |
                  |                    +------+------+   +------+------+
          +-------v--------------------------v-----------------v------+
          |                        pt_axi (AXI5 manager)               |
          +-------------------------------+----------------------------+
                                          | 128-bit AXI5 to the L2
   APB4 --> pt_regs (online mask, timeout, partitions, error log, irq)
```

## Features

- ITLB of 32 and DTLB of 48 entries per hart, fully associative, 4 KiB,
  2 MiB, 1 GiB and 512 GiB pages (256 TiB in the NATIVE build), ASID, VMID
  and global tags, tree pseudo-LRU, two-cycle hit at one lookup per cycle,
  four misses outstanding per TLB.
- L2 TLB slice per hart in single-port RAMs: 2,048 entries 8-way for 4 KiB
  pages and 256 entries 4-way for superpages, four pipeline stages, eight
  MSHRs with same-page merging.
- One walker with eight walks in flight: Sv39 and Sv48, Sv57 in the NATIVE
  build, and VS-stage over G-stage translation in the HYP build, every fault
  check with the faulting guest address, hardware A/D update by AXI5
  AtomicCompare.
- Walk caches per stage (32 VS, 32 G-stage, 16 nested entries), partitioned
  by VMID.
- Shootdown by command pages: up to 8 actions of the SFENCE.VMA, HFENCE.VVMA
  and HFENCE.GVMA operand forms per request, 32 requests in flight, status
  vector and completion record written to memory, offline harts skipped.
- Two builds from one source: HYP (two-stage, 14-bit VMIDs) and NATIVE
  (single stage).

The interface is specified in `doc/interface.rst` and the internal structure
in `doc/architecture.rst`. The register header for software is
`sw/pt_regs.h`.

## Use

```
make lint      # Verilator -Wall and slang on both builds
make elab      # no latch, loop, undriven or multiply driven net
make test      # unit testbenches and the top-level regression
make model     # protocol models (needs the rumur package), outside CI
```

`make test` is the test command that continuous integration runs, after
`make lint elab`. The tools that run each step and their versions are listed
in `tools/README.rst`.

## Measured results

Results are filled in from the runs named in each row.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| L1 hit latency | 2 cycles, 1 per cycle | not yet measured | `make test` |
| L2 hit latency | 6 cycles after L1 | not yet measured | `make test` |

## Known issues

- The inter-cluster unit is not built. Its links are held idle and targets
  in other clusters time out.
- Event counters are not built.
- Coverage, formal proofs, mutants, synthesis and layout are not run yet.
