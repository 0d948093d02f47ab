# Figurehead-FIB

Figurehead-FIB (`fhd_top`) is a route and ACL lookup engine for a provider-edge router. It returns one longest-prefix route and one ACL verdict for every packet key, five keys in every six cycles of one 360 MHz clock (300 Mpps), at a fixed latency of 44 cycles. Tables change while lookups run, through a command stream, and every table lives in single-port SRAM.

```
                 +---------+   trie key   +-----------+  best ptr   +---------+
 key  ---------->| fhd_key |------------->| fhd_trie  |------------>| fhd_res |----> result
 (valid/ready)   | root tbl|              | L0 .. L10 |             | results |
                 | ranges  |-- tuples --->+-----------+   +-------->| host tbl|
                 | hashing |------------->| fhd_acl   |---+ verdict +---------+
                 +---------+  host probe  | 16 banks  |                 ^
                      ^                   | stash     |                 |
                      |                   +-----------+                 |
                      |            bank update ports ^                  |
 cmd stream --->+---------+ cmd  +----------+        |                  |
 cpl stream <---| fhd_ctl |----->| fhd_rupd |--------+------------------+
 AXI4-Lite  <-->| arbiter |----->| fhd_aupd |--------+  (ACL banks, stash, host table,
                +---------+      +----------+              tuple masks, range checkers)
                                    |   ^
                                 +-----------+
                                 | fhd_alloc |
                                 +-----------+
```

## Features that work

- Lookup pipeline of 44 cycles: VRF root table, 11-level tree-bitmap trie with stride 6 (IPv4 /0 to /32, IPv6 /0 to /66), a /48 bitmap in every level-7 node, skip rows that stand for chains of nodes with no prefix and one child, a registered best-match pointer read once from the result memory, IPv6 /128 host routes overriding the trie, ACL tuple-space search over 16 cuckoo banks and a 64-entry stash with its own mask copy per entry and 64 port-range checkers, priority resolve (higher priority, then lower rule ID).
- Canonical trie: after every command each chain of nodes with no prefix, no /48 bit and one child is exactly one skip row (levels 1 to 9, up to nine levels, with the chain's key bits and a pointer to its one target node), so the rows in use depend only on the route set. Inserts split skip rows at any position and deletes merge chains, each with one publishing write.
- Memories built from ASAP7 fakeram tiles behind one wrapper, with requests registered beside every group of eight tiles and read data registered per group, so each memory has a fixed read latency (3 cycles, 4 for the result memory) that the pipeline and the update engines share.
- Slot arbiter: `key_ready` low one cycle in six, and every memory's sixth cycle reserved for updates.
- Every command on a 64-bit AXI4-Stream, with completions on a second stream: route insert, replace and delete with copy-on-write into fresh blocks, one publishing write per command and a 48-cycle publication fence; host-route insert, replace and delete; ACL rule insert and delete by tuple, masked key and range references; tuple-mask writes with the IPv6 partner rules; range-checker writes; NOP; every refusal status.
- Cuckoo inserts with a breadth-first search over at most 128 buckets and moves of at most 32 steps, copy before clear, stash spill and refill on delete.
- One allocator per pool, working side by side, with its list heads and reserve addresses in a small register file. In the node pools of levels 1 to 10, free blocks carry a tag in their first and last word and sit on doubly linked lists by size range, and a released block merges with free neighbours above and below and lowers the bump pointer when it ends there. Level 0 and the result pool keep singly linked class lists. Every pool has bump allocation, splitting of a larger free block, a 64-cycle deferred-free queue timed from the publishing write, a delete reserve per size class refilled in the pool that drew it from a block the same delete unlinks, and a check and take that are one operation. A command starts only when no pool has more than two releases due, and a publishing write waits for queue room.
- A skip row whose level count would pass level 10 ends a lookup as a miss at that level, and a route command that meets one completes BAD_ROW with the tables unchanged.
- AXI4-Lite registers: identification, control, status, interrupts, lookup and command counters, occupancy, free words per pool, longest update time. The C header is `sw/fhd_regs.h`.
- Reset sweep of the root table, host table and ACL memories while `key_ready` and `s_cmd_tready` stay low.

The port and register behaviour is specified in `doc/interface.rst`, the design is described in `doc/architecture.rst`, and the review findings with the test that covers each are in `doc/design_review.rst`.

## Using it

```
bash .ci/run      # what CI runs: make lint, elab, test, coverage, formal and mutants, in three lanes
make lint         # Verilator -Wall and slang on the shipped build
make elab         # Yosys elaboration: no latch, loop, undriven or multiply driven net
make test         # unit testbenches and the top-level suite (COVERAGE=1 runs it on the coverage builds)
make coverage     # line, branch and cover-point coverage of the RTL over the same suite
make formal       # SymbiYosys proofs at small sizes
make formal-long  # deeper bounded proofs that take longer than CI allows (outside CI)
make mutants      # the committed RTL mutants, each run on a copy against its test
make synth        # full-size synthesis with the OpenROAD flow on ASAP7, failing a negative slack
                  # (outside CI)
make pnr          # layout of every part at the reduced size, PNR_JOBS (2) at a time, then the
                  # gate-level checks of the whole reduced netlist, or one part with FHD_UNIT=res
                  # (outside CI)
make pnr-synth    # the synthesis step of make pnr alone, failing a negative slack (outside CI)
make gate         # gate-level reset from unknown state and the smoke and random tests of the whole
                  # reduced netlist, or with FHD_UNIT one unit's netlist in place of its RTL (outside CI)
make capacity     # route capacity runs at CAPACITY_SCALE percent of the rated tables (outside CI)
make planted      # deliberate test bugs for the result-order checks (outside CI)
```

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang, SymbiYosys with abc, yices and bitwuzla, Icarus Verilog for `make gate`, and OpenROAD-flow-scripts in `$FLOW_HOME` for `make synth` and `make pnr`. The define `FHD_REDUCED` selects the reduced-size build (512 rows per node memory, 2,048 result words, 320 rows per host way, two ACL tuples of 160 rows, an 8-entry stash and 8 range checkers), which keeps the logic of every unit. No command may name its missing tuples 2 to 7 or range checkers 8 to 63, and the design guide gives its sweep, bucket rows and pool sizes. It is used for layout, the gate-level checks and a second top-level testbench (`make tb-reduced`), on which the allocator's merge tests run against small pools. The define `FHD_FORMAL`, passed only by the ACL findability proofs together with `FHD_REDUCED`, shrinks the ACL update engine's tables further (two tuples of 10 rows, a 2-entry stash, a cuckoo search of at most 16 reads and 4 moves) and leaves its logic unchanged. The define `FHD_FORMAL_MOVE`, passed together with `FHD_FORMAL` only by the move proofs, cuts the ACL to one tuple of two rows per way and the cuckoo search to 4 reads and 2 moves, the smallest size at which an insert must move a rule, and also leaves the logic unchanged. The define `FHD_FORMAL_ALLOC`, passed only by the allocator proofs, cuts the node pools to four size classes, and `FHD_FLOP_REGFILES` keeps the allocator's register files in flip-flops for the proofs. Without it, synthesis maps each register file of more than 64 bits to one ASAP7 `fakeregfile_32x46` macro.

## Measured results

The figures below were measured in this repository's own runs. Each names the make target and test that printed it. A figure measured on earlier RTL says so.

| Figure | Requirement | Measured | Target (test) |
| --- | --- | --- | --- |
| Lookup rate | 297.6 Mpps | 300.0 Mpps: over 200,000 keys at 5 of 6 cycles, no result differing from the model | `make test` (linerate) |
| Lookup latency | 44 cycles or less | 44 cycles on every result of every test | `make test` |
| Route update time at full lookup load | mean 400, max 2,000 cycles | mean 123, max 668 over 1,000 updates | `make test` (route_latency) |
| Update of a full 127-entry result array at levels 7 and 10, with releases of earlier deletes falling due during the update | 2,000 cycles | longest 1,605 cycles at each level (mean 1,593 over 12 timed updates per level, each behind deletes whose releases fall due inside it) | `make test` (route_wide_pending) |
| ACL slot occupancy at the first stash spill, 8 IPv4 tuples | 85% | missed: lowest 83.06% (8,505 of 10,240 slots, draws 174 and 546), mean 86.69%, and 44 of 1,000 draws under 85%, in the reference model with the cuckoo insert order of the interface guide. Against the block, draw 1 (86.70%) and draw 174 spill at the same insert as in the model with every insert placed as in the model, and the top-level fill of seed 1 spills at 87.3% | `make test` (unit_aupd_occupancy_v4 over draws 1 to 1,000, unit_aupd and acl_occupancy against the block). Draw 174 against the block ran outside CI: `make -C dv/unit/aupd run SEEDS=174 FILL_SEEDS=174` |
| ACL slot occupancy at the first stash spill, 4 IPv6 tuples | 85% | missed: lowest 83.40% (4,270 of 5,120 slots, draw 234), mean 87.21%, and 22 of 1,000 draws under 85%, in the reference model as above. Against the block, draw 1 (86.04%) and draw 234 spill at the same insert as in the model with every insert placed as in the model, and the top-level fill of seed 1 spills at 86.8% | `make test` (unit_aupd_occupancy_v6, unit_aupd and acl_occupancy as above). Draw 234 against the block ran outside CI: `make -C dv/unit/aupd run SEEDS=234 FILL_SEEDS=234` |
| Host routes loaded before the first TABLE_FULL | 32,768 | 32,768 with no refusal | `make test` (dv/unit/aupd, seed 1) |
| Node and result SRAM bits per route at 90% of rated capacity | 96 | 94.14 at the declared sizes (27,763,774 bits); 134.33 padded to ASAP7 tiles (39,616,512 bits). The canonical trie of the rated table in prefix order needs 82.88 | `make capacity CAPACITY_TESTS=capacity_full CAPACITY_ARGS=+model_only` |
| Host table bits per host route | | 198.75 (6,512,640 bits over 32,768 routes) | the same |
| Full rated table in prefix order, 327,680 routes | no refusal | no refusal: 262,144 IPv4 and 65,536 IPv6 routes stored, words in use equal to the canonical trie in all 12 pools, 2,000 spot lookups checked against the model, 7,129,877 checks passed. Bulk load without lookup traffic, mean 205.7 and max 874 execution cycles per command, 11,956 s of simulation | `make capacity` (capacity_full) |
| Random-order load of 90 percent of the rated table, 294,912 inserts | no refusal | no refusal: 235,930 IPv4 and 58,982 IPv6 routes stored, words in use equal to the canonical trie in all 12 pools, 2,000 spot lookups checked against the model. Without lookup traffic, mean 203.0 and max 859 execution cycles per command | `make capacity` (capacity_churn) |
| Churn after that load, 32,768 delete and insert pairs at full lookup load | no refusal | no refusal: 65,536 commands while 13,217,010 lookups were accepted in as many ready cycles, update time mean 242.0 and max 842 cycles (inserts that split a skip row mean 125.3, max 184; deletes that merged a chain mean 100.8, max 149), words in use equal to the canonical trie in all 12 pools, 2,000 lookups checked against the model after it, 7,982,170 checks in the whole run, 13,915 s of simulation | `make capacity` (capacity_churn) |
| Line and branch coverage of the RTL | 90% each | line 96.5% (628 of 651), branch 97.4% (859 of 882), every cover point bin hit, in the clean-clone run below | `make coverage` |
| Formal proofs | | 10 jobs in CI pass: 3 unbounded, 4 bounded at depths 12 to 68 and 3 covers; 13 jobs outside CI (see below) | `make formal` |
| RTL mutants | every row killed or waived, at most two waived | 38 rows: 37 killed, and m41 waived as an equivalent fault (see the known issues), in the clean-clone run below | `make mutants` |
| Deliberate test bugs for the result-order checks | every one caught | 4 of 4 caught when last run, not rerun on the current RTL | `make planted` |
| CI run on a clean clone | 120 minutes, aim 30 | all six targets passed in 36 min 39 s on commit 33b7e4d, beside a layout: lint 149 s, elab 727 s (two Yosys processes), formal 344 s (10 jobs), the route update bench build 608 s, test 2,193 s (94 runs on the coverage builds with 4 jobs, 92 passed and unit_aupd_occupancy_v4 and unit_aupd_occupancy_v6 failed as listed known issues), the coverage report 6 s and mutants 1,872 s (38 rows). The aim of 30 minutes is missed in this run | `bash .ci/run` |

### Synthesis

Slack in parentheses is the worst setup slack at the slow corner, on data pins before placement, as `scripts/synth_report.sh` times it with `syn/constraints.sdc`. `make synth` and `make pnr-synth` fail a negative slack.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| Whole full-size build | 360 MHz | 777,763 cells with 662 macros (587 fakeram7_2048x39, 64 fakeram7_256x256, 11 fakeregfile_32x46), worst setup slack +705 ps and no negative slack, in 40 min 44 s and 3.1 GB, commit 5f900a0. The ACL stash is 258,534 cells of it | `make synth` |
| ACL and ACL update parts at reduced size | under 40,000 cells each, 360 MHz | acl_lookup 17,869 with 8 memory tiles (+348 ps, commit b7667b7), acl_stash 32,167 (+200 ps), aupd_rows 38,585 (+180 ps), aupd_path 32,400 (+167 ps), aupd_core 13,264 (+171 ps), aupd_stash_scan 4,451 (+269 ps). The ACL update figures are of the RTL with the registered publish, before the hash buckets took their early boundary in `syn/constraints.sdc`, which gives their receiving paths more time | `make pnr-synth FHD_UNIT=aupd_core` and likewise |
| Route update engine parts at reduced size | under 40,000 cells each, 360 MHz | rupd_seq 32,117 (-839 ps), rupd_walk 10,095 (+23 ps), rupd_skip 8,464 (-29 ps), rupd_ports 17,089 (-534 ps), rupd_blocks 2,000 (-19 ps), commit 33dd8c5. The negative slacks of rupd_seq and rupd_ports are chains from a bank acknowledge to the command publish and to the allocator, which `syn/constraints.sdc` names, and those of rupd_skip and rupd_blocks are port paths that lost their margin to the 50 ps skew charge | `make pnr-synth FHD_UNIT=rupd_seq` and likewise |
| Allocator at reduced size | under 40,000 cells, 360 MHz | 44,557 cells with 11 register file macros (+11 ps), commit 33dd8c5 | `make pnr-synth FHD_UNIT=alloc` |
| Trie parts at reduced size | under 40,000 cells each, 360 MHz | trie_head 24,918 cells with 12 memory tiles (+280 ps), trie_tail 22,429 with 10 tiles (+386 ps), commit b7667b7 | `make pnr-synth FHD_UNIT=trie_head` and likewise |
| Whole reduced-size build | 360 MHz | 338,085 cells with 51 macros (2 fakeram7_2048x39, 38 fakeram7_256x256, 11 fakeregfile_32x46), worst setup slack +714 ps and no negative slack, commit 5f900a0 | `make pnr-synth` |

The slack figures of `make synth` and `make pnr-synth` leave out every path from `rst_n`, which `scripts/synth_report.sh` declares a false path because before placement that net reaches every register unbuffered. Because `rst_n` is a synchronous reset with no register inside the block, its release must reach every flip-flop within one cycle, and no layout times that network at full size.

### Layout

The whole reduced-size block is far past 40,000 cells, so `make pnr` lays it out unit by unit at the reduced size, each unit through its flat-port wrapper (`syn/fhd_<part>_layout.sv`), from the one `syn/config.mk` and `syn/constraints.sdc`, at 360 MHz. fhd_trie, fhd_acl, fhd_aupd and fhd_rupd are laid out in parts: `trie_head` and `trie_tail`, `acl_lookup` and `acl_stash`, `aupd_rows`, `aupd_path`, `aupd_core` and `aupd_stash_scan`, and `rupd_walk`, `rupd_skip`, `rupd_seq`, `rupd_ports` and `rupd_blocks`. fhd_res, fhd_ctl, fhd_key and fhd_alloc are laid out whole. The wrappers of the parts repeat the wiring of their units. After the 17 layouts, `make pnr` synthesizes the whole reduced block and runs `make gate` on its netlist. It fails if any layout or the gate-level checks fail, and it lists each part's verdict. Tiles and flip-flops share one clock tree in each unit. Cells are counted after synthesis.

Every port is timed against a boundary time within the cycle that the units at both of its ends share: mid-cycle, or the fraction that `syn/constraints.sdc` lists for a signal that passes through a unit without a register or feeds a long path behind one. Each side also allows 60 ps of wire between the units and charges 50 ps of clock skew, on the setup and the hold side, and every path holds back 20 ps of jitter for setup. A path from a register in one unit through both units' logic to a register in the other is therefore timed against one period. `make pnr` fails a unit whose registers that meet a port are clocked more than 40 ps from their mean, so the clock arrivals at the two registers of a port path stay within the 100 ps that the two skew charges allow when the top level balances the units' mean arrivals below to within 20 ps at both corners.

| Part | Cells (tiles) | Die (um) | Unrouted nets | DRC | Setup WC / BC (ps) | Hold WC / BC (ps) | Clock arrival at the port registers, WC / BC (ps) | Run | Target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| fhd_ctl | 15,910 (0) | 81 x 81 | 0 of 19,089 | 0 | +12.7 / +175.5 | +62.0 / +13.4 | 179.4 to 200.6, mean 188.8 / 107.5 to 122.5, mean 114.6 | 4,335 s, 6.6 GB, commit 569666c | `make pnr FHD_UNIT=ctl`: passed |
| fhd_key | 16,302 (1) | 70 x 184 | 0 of 23,161 | 0 | +270.1 / +439.1 | +74.2 / +15.3 | 204.3 to 256.5, mean 225.5 / 126.0 to 174.1, mean 146.6 | 3,672 s, 8.7 GB, commit e6d3cbd | `make pnr FHD_UNIT=key`: passed |
| fhd_res | 8,797 (9) | 206 x 194 | 0 of 18,897 | 0 | +18.9 / +179.8 | +28.2 / +3.1 | 257.3 to 346.1, mean 294.8 / 146.7 to 205.1, mean 168.7 | 3,163 s, 9.5 GB, commit 1021d14 | `make pnr FHD_UNIT=res`: failed, because the port registers reach 51.3 ps after their mean at the slow corner, over the 40 ps allowed |
| aupd_stash_scan | 4,451 (0) | 45 x 45 | 0 of 7,878 | 0 | +90.9 / +310.6 | +65.7 / +15.1 | 128.8 to 134.9, mean 131.9 / 72.7 to 79.0, mean 76.0 | 933 s, 3.2 GB, commit e6d3cbd | `make pnr FHD_UNIT=aupd_stash_scan`: passed |
| aupd_path | 32,400 (0) | 113 x 113 | 0 of 30,848 | 0 | +26.3 / +185.8 | +65.4 / +23.0 | 196.7 to 250.2, mean 234.5 / 126.9 to 159.5, mean 147.0 | 7,901 s, 11.0 GB, commit 5f900a0 | `make pnr FHD_UNIT=aupd_path`: passed. The first attempt (commit e6d3cbd) missed setup by 8.5 ps at the slow corner on a path from `host_hash_bucket`, then timed from mid-cycle |
| acl_stash | 32,167 (0) | | | | | | | 3,832 s, commit e6d3cbd | `make pnr FHD_UNIT=acl_stash`: stopped in detailed routing, where the machine ended the router for memory at 13.5 GB in its second pass (10,655 violations after the first), while another layout ran beside it |
| acl_lookup | 17,869 (8) | 180 x 194 | | | | | | 3,521 s, commit 1021d14 | `make pnr FHD_UNIT=acl_lookup`: failed in global routing with 44 overflows (M4, M6), after hold repair inserted 11,828 buffers |
| aupd_core | 13,264 (0) | 190 x 190 | | | | | | commit e6d3cbd | `make pnr FHD_UNIT=aupd_core`: stopped in detailed routing, where the router passed 15 GB at a fifth of its first pass with four threads and the machine ended it for memory |

The constraints and configuration of the commits named differ from this tree's only in entries that match no port or setting of that part, except where the known issues say otherwise, and the RTL of each part is this tree's. The clock arrival figures are the insertion delays of each unit's own tree, from its clock pin to the register clock pins, which an integrator balances. The other parts (trie_head, trie_tail, aupd_rows, the five fhd_rupd parts and fhd_alloc) have not been laid out, and plain `make pnr` has not been run to its end (see the known issues).

### Formal jobs

Times are wall clock of single runs on a loaded machine.

| Job | Property | Engine | Depth | Time |
| --- | --- | --- | --- | --- |
| fhd_bank_grant | every bank update request granted within six cycles, no lookup in the update cycle | abc pdr | unbounded | 5 s |
| fhd_ctl_order | for any behaviour of the completion sink (`m_cpl_tready` free) and any engine latency, every received command completes exactly once, in order, with its own opcode and tag, nothing is completed that was not received, a completion held off by the sink stays steady, and publishing writes are at least 48 cycles apart given engines that publish only while the fence is open. Progress is asserted only for engines that finish within 4 cycles. While commands wait, 48 cycles never pass without a completion, not counting cycles in which the sink holds a completion off, and if the sink never holds one completion off for more than 16 cycles, 64 cycles never pass without a completion. The reset sweep is shortened to 16 rows by a parameter that only the harness sets. The induction rests on two invariants over the unit's internal registers (completion queue, dispatcher and command buffers), so a change to those registers needs the harness changed with it | smtbmc yices, k-induction | unbounded (induction over 20 steps) | 9 s |
| fhd_ctl_full_reach | covers, with the sink free: the completion queue full (8 entries) while the dispatcher waits for room with both command buffers full behind it, and a followed command that waited in a buffer behind the full queue completing | smtbmc yices | cover, 40 | full queue at step 28, the waiting command completed at step 36; 6 s |
| fhd_rupd_fence | the route engine publishes only while the fence is open and only in the cycle its bank write is granted, its walk reads only the root table and node levels 0 to 10, and a command that completes BAD_ROW writes nothing, with node memories that return any word | smtbmc yices | 28 | 241 s |
| fhd_alloc_own, fhd_alloc_own_node | no word handed out twice while held or deferred, free plus allocated plus deferred plus reserve words equal the pool size, and (level-4 pool) no tag in the first or last word of a block held, deferred or in reserve, with memory words that start with any contents (one 24-word pool, release delay 4, queue depth 2) | abc bmc3 | 12, 20 | 35 s, 92 s |
| fhd_alloc_release | no block falls due before 64 cycles after its publishing write, and every block falls due by then | abc bmc3 | 68 | 14 s |
| fhd_alloc_defer_room | no deferral finds a pool's deferred-free queue full, given that publishing waits for room | abc pdr | unbounded | 223 s |
| fhd_alloc_merge_reach | covers, at the `FHD_FORMAL_ALLOC` size (one level-4 pool of 5 words): a release that merges below, above and both ways, the same from the deferred queue, and the bump pointer lowered with the block below | smtbmc yices | cover, 58 | below at step 39, both ways at 45, bump lowered at 57; 60 s |
| fhd_alloc_refill_reach | covers: a reserve refill whose rest merges with the free block above | smtbmc yices | cover, 40 | step 39, 28 s |
| fhd_alloc_merge_first_reach_long | covers, with the commands free: the first release that merges with the block below | smtbmc yices | cover, 21 | step 20, 200 s |
| fhd_alloc_own_merge_long | the properties of fhd_alloc_own_node at the `FHD_FORMAL_ALLOC` size, three blocks in hand, every access granted at once | smtbmc bitwuzla | 23 | not completed: steps 0 to 20 held in one yices run (about 45 min), steps 20, 21 and 22 each held in a run of its own (365, 345 and 422 s), steps 23 and 24 gave no result in 10 minutes |
| fhd_alloc_own_long | as fhd_alloc_own | smtbmc yices | 20 | not completed: steps 0 to 13 held, stopped after about 11 minutes at step 14 |
| fhd_rupd_reach_long | covers: the publishing write of a skip row split and of a merge into a regular node | smtbmc yices | cover, 44 | both at step 43, 371 s, on the route engine before its split into modules |
| fhd_rupd_fence_long | as fhd_rupd_fence, deep enough for a split or a merge | smtbmc yices | 44 | 3,927 s, on the route engine before its split into modules |
| fhd_aupd_findable_long | a chosen IPv4 rule of tuple 0 is in one of its buckets or in the stash in every cycle until a delete of it is accepted, from a loaded table that the solver chooses under the assumptions listed in its .sby file, at the `FHD_FORMAL` sizes | smtbmc bitwuzla | 20 | 731 s |
| fhd_aupd_reach_long | covers: a stash refill of the followed rule | smtbmc bitwuzla | cover, 20 | no result within one hour before the registered publish, and stopped after 187 s on the present RTL, so the job does not pass |
| fhd_aupd_spill_reach_long | covers: the followed rule spilled into the stash by its own insert, from a start table of full buckets | smtbmc boolector | cover, 27 | step 26, 291 s |
| fhd_aupd_spill_findable_long | findability, as above, from the spill job's start table and first command | abc bmc3 | 27 | 474 s |
| fhd_aupd_move_reach_long | covers: the followed rule moved whole to its other way by an insert that can succeed only by that move | smtbmc boolector | cover, 41 | step 40, 802 s |
| fhd_aupd_move_findable_long | findability through that move | smtbmc boolector | 41 | not completed (see the known issues), and not run on the present RTL |
| fhd_aupd_pair_reach_long | covers: at the `FHD_FORMAL_MOVE` sizes, the followed rule moved whole to its other way by a single insert that can succeed only by that move | smtbmc boolector | cover, 37 | step 36, 620 s |
| fhd_aupd_pair_findable_long | findability through that move, and at idle no request, read or search of the command left and a consistent table, under the assumptions listed in its .sby file | abc bmc3 | 37 | 717 s |

The first ten run in `make formal`, the rest in `make formal-long`. Each property is also a concurrent assertion in the bound checkers (`rtl/chk/`), which run in every simulation. The exceptions are the two induction invariants of fhd_ctl_order, which relate its harness counters to the unit's registers, and its 64-cycle bound for a fair sink, which follows from the 48-cycle one (`a_cpl_completes` in `fhd_ctl_chk`, which likewise does not count cycles in which the sink holds a completion off).

## Known issues

Each line is a failing check, a missed target, or a part not yet built.

- The full-scale capacity runs used table seed 1 only. Seeds 2 and 3 ran only in the testbench's replay of the allocator, which finishes every release before the next command. The churn draws one delete and one insert at a time from the live and spare routes.
- Allocator area: fhd_alloc is 44,557 cells at reduced size (`make pnr-synth FHD_UNIT=alloc`), over the 40,000 at which the other units were split for layout, and `make pnr` lays it out whole. Moving its list heads and reserve addresses into one register file per pool brought it down from 80,339 cells. A split into two parts (the steering, answer mux, level 0 and levels 1 to 5, against levels 6 to 10 and the result pool, 21,514 and 22,831 cells) was synthesized outside the repository and missed timing by 122 and 137 ps before placement, because a pool's acknowledge and its start flag then cross a third boundary on the way to the answer mux, so it was not kept. fhd_alloc has not been laid out.
- The full-scale capacity runs above used the allocator before its register files. The register-file version is meant to hand out the same blocks in the same cycles. A trace of every bank request, grant and POOL_FREE change was identical between the two over the allocator unit bench (seed 1, 20,000 operations) and the 16 reduced-bench runs of the merge tests, which is a comparison by simulation and not a proof, and the trace module is not part of the repository.
- Level 0 has no spare row at the rated table: every one of the 2,048 roots is in use once every VRF and family holds a route.
- Layout: fhd_ctl, fhd_key, aupd_path and aupd_stash_scan lay out clean at both corners (see Layout), and plain `make pnr` fails, because the other parts fail or have not been run. fhd_res misses its clock arrival spread after five attempts (one of them ended by the machine for memory in detailed routing): its last layout routes every net with no DRC violation and no negative slack, but its port registers are clocked up to 51.3 ps after their mean at the slow corner, over the 40 ps allowed (the best, commit 843fdbb with the earlier clock tree settings, reached 42.0 ps before the mean). The clock tree of the units with tiles now places its branch buffers without regard to the tiles and lets detailed placement move them into the nearest channel (`FHD_TILE_CTS_ARGS` in `syn/config.mk`), because the tile-aware legalizer had moved buffers about 120 um from their loads. In placement-based estimates this narrowed the flip-flop spread of acl_lookup from 424 to 94 ps at the slow corner and its worst hold before repair from -285 to -44 ps, but it leaves about 50 ps of spread among the port registers in the 11 um band of rows above the tiles, where the pins of the top edge meet them. A floorplan that gives those registers more room was not tried. acl_lookup, the second attempt, passed clock tree synthesis and hold repair (11,828 buffers) but failed global routing with 44 overflows. aupd_path passed on its second attempt, once the hash buckets, which leave the core from registers, took an early boundary. aupd_core ran out of the machine's memory in detailed routing with four threads, and the ACL update row store and core parts now route on two threads, which no layout has tried. acl_stash was ended for memory too, at 13.5 GB in the second pass of detailed routing beside another layout, after a first pass that left 10,655 violations, so its stash muxes may be congested at this die size. Not laid out yet: `trie_head`, `trie_tail`, `aupd_rows`, the five parts of fhd_rupd and fhd_alloc. Each part takes about 50 to 95 minutes and 7 to 11 GB here, and two at a time is the most the machine's memory allows. The `aupd_rows` and `aupd_core` parts have about 8,100 ports each, because fhd_aupd_rows passes whole table rows across its boundary, so their dies are sized for pins (59 and 60 percent of the pin slots). The trie, ACL and fhd_aupd wrappers were compared with the whole-unit wrappers by random simulation only (100,000 to 200,000 cycles each, no mismatch) before the ACL update engine's registered publish, and that comparison is not in CI.
- Port budgets not met before placement: under `syn/constraints.sdc`, rupd_seq (-839 ps), rupd_ports (-534 ps), rupd_skip (-29 ps) and rupd_blocks (-19 ps) have negative slack (see Synthesis), so `make pnr-synth` fails them and no layout of those parts can pass. The chains that the constraints' comment lists (a bank acknowledge through rupd_ports and the sequencer to the command publish, and to the allocator) cross up to four unit boundaries without a register, and the wire, skew and jitter allowances of the crossings alone leave them less than one period. They need a register in the RTL. The ACL update engine's chains have one (its fence copy, its publish and configuration writes, its search masks and its bucket indices are registered), and its parts now have +167 to +180 ps.
- Many ports of aupd_core (5,659 of 8,086), rupd_ports (8,090 of 15,706) and fhd_alloc (3,419 of 4,504) meet no live register inside their part, so their delays are counted from the fallback reference register, whose clock arrival after clock tree synthesis need not match that of the registers at the ends of their paths. No finished layout of those parts exists yet.
- `syn/fhd_rupd_layout.sv`, the whole route engine behind flat ports, has no boundary entries of its own in `syn/constraints.sdc`, so its through paths are timed from mid-cycle and it is not a layout part. Hierarchical synthesis had found two drivers on every bit of the allocator's memory link (the interface port of `u_blocks` and the link outputs of `u_ports`), which stopped `make synth` and `make pnr`. The block keeper now takes the block requests alone, and `make elab` checks drivers across module ports as hierarchical synthesis sees them. The hierarchical check of `syn/fhd_rupd_layout.sv` was run with Yosys on its own (no problem found), but `make pnr-synth FHD_UNIT=rupd` was not run on this tree.
- Request wires not measured: every node memory takes its lookup request from the previous level's count and add in the same cycle (level 5, two groups over 15 tiles at full size, is the widest), and the result memory's request crosses 22 groups over 171 tiles in the cycle after the registered pointer. The slot broadcast to every bank is unmeasured too. No full-size layout exists.
- The reset network is not timed at full size, because the synthesis slack leaves out the paths from `rst_n` and no full-size layout exists.
- Gate-level test: the whole reduced netlist runs without timing, with two-state cell models taken from the Liberty functions and no SDF, only on seed 1 of smoke and random. `make pnr` runs these checks after its layouts, and they were run on their own here (`make pnr-synth` and `make gate`, commit 5f900a0), where the netlist left reset from X in Icarus with every control output known and passed smoke (5,225 checks) and random (226,031 checks). The unit runs (`make gate FHD_UNIT=res`, `ctl`, `key`) used netlists of earlier RTL.
- Formal, route fence: `fhd_rupd_fence_long` reaches depth 44, where a split and a merge into a regular node publish, but a merge through a surviving ancestor was not reached, and the two deep route jobs last ran before the route engine was split into modules (`fhd_rupd_fence` in CI runs on the split engine).
- Formal, ACL findability through a cuckoo move: `fhd_aupd_pair_findable_long` passes at depth 36 in one abc bmc3 run (2,711 s, from a copy of the job that differs only in file paths). Step 35 is the earliest step at which the move's last write can take effect, so the bound holds the whole move only when no grant is withheld; a move stretched by withheld grants, moves of two steps and commands after the first are not covered. A copy with a planted fault (the move writes an empty slot) failed at step 35, so the run is not vacuous. abc pdr gave no unbounded result in 1,488 s. At the `FHD_FORMAL` sizes the depth-40 move proof did not complete and `fhd_aupd_reach_long` gave no result in an hour. The three move and spill cover jobs last ran before the stash read port.
- Formal, allocator: merging is proved only to depth 22, in separate runs of `fhd_alloc_own_merge_long` (steps 0 to 20 in one run, 20, 21 and 22 each alone), which reaches the first merge with the block below (step 20) but not the merge both ways (step 45) or the bump lowering (step 57); those are covers. No unbounded proof was reached, and `fhd_alloc_own_long` stopped at step 14. The ownership harness assumes legal requests, one at a time, and no other writer of the pool memory.
- The checker assertion `a_tag_free_only` treated the words of a returned block (BLOCK_FREE) as held until the acknowledge, while the pool writes the merged tag before it; it now accepts them from the start of the release. The route engine never sends BLOCK_FREE, so no simulation reaches the changed case.
- Mutants: m41 is waived as an equivalent fault. It sets the back-link valid flag of a free block's tag, which is copied between tags but never decides an operation, because a list head is found by comparing its address with the head register.
- `fhd_aupd_formal_chk` follows IPv4 rules only, one at a time, because an IPv6 rule spans two tuples. That no rule is stored twice is checked by the proofs alone.
- Result order: with the route fence forced open, the review's sequences (a node, host or ACL write followed by a /0 replace) are not caught, because their two writes meet the lookup offsets exactly and no lookup straddles them. Only a range-checker write ahead of the replace shows that fault (publish_fence). The host and ACL engine's fence cannot be seen at the ports, so it rests on `fhd_ctl_chk` and the `fhd_ctl_order` proof.
- The deferred-free queue's room gate is tested in the allocator unit bench and proved by `fhd_alloc_defer_room`. A top-level test cannot fill the queue, because deletes publish at most twice per 64 cycles.
- The merge churn tests on the reduced bench (alloc_merge_churn, alloc_merge_fragment) stop filling at their tenth refusal and then drain to about 250 to 300 routes, because only inserts are refused, so only pool 2 runs short and pools 3 to 10 split rarely. Their fragment figures come from the testbench's word-level replay, which follows the same canonical trie as the model.
- The route tests' scan for NO_SPACE judges a refusal by free words only. In the result pool, which does not merge, it can flag a refusal that the specification allows, so route_wide_pending refuses the reduced bench, whose result pool cannot hold two full arrays and a copy.
- A command that hangs is reported only after 200,000 cycles by `wait_commands`.
- One run of alloc_reserve_merge aborted in the simulator with `free(): invalid pointer` while a string built by a conditional expression was passed to a task. Holding the string in a variable avoided it; the cause was not found.
- An ACL insert or delete among stash rules that collide in both buckets confirms them one per cycle with a single key comparator, so it takes up to about 64 cycles longer.
- Area: the stash (`fhd_acl_stash`, 258,534 cells at full size in `make synth`) is a third of the block's cells.
- ACL occupancy target missed for IPv4 and IPv6. Over draws 1 to 1,000 in the reference model, the first stash spill of the eight IPv4 tuples comes at 83.06 percent at the lowest (draws 174 and 546) and at 86.69 percent on average, with 44 draws under 85 percent. That of the four IPv6 tuples comes at 83.40 percent at the lowest (draw 234) and at 87.21 percent on average, with 22 draws under 85 percent. `unit_aupd_occupancy_v4` and `unit_aupd_occupancy_v6` check each family's lowest figure and are listed in `dv/tests/known_issues.txt`. In CI only draw 1 runs against the block. Draws 174 and 234 were run against the block outside CI (`make -C dv/unit/aupd run SEEDS=174 FILL_SEEDS=174`, and likewise for 234), where each spills at the same insert as in the model with every insert of both families placed as in the model, and each of these runs fails its own occupancy check. On both draws a search bounded only by the table finds a path of 8 moves, so these spills come from the bound of 64 buckets per list. A longer search alone would still miss the target, because with lists as long as a way (`make -C dv/unit/aupd_occupancy run FAMILY=v4 SEARCH_LIST=640`, and likewise for v6) 3 IPv4 draws (lowest 84.27 percent, draw 718) and 1 IPv6 draw (84.65 percent, draw 365) still spill under 85 percent, so the number of rows per tuple limits the figure as well as the search.
- The capacity test checks its bulk loads through completion status, the route counters, POOL_FREE against the canonical trie and 2,000 spot lookups, not through the reference model, which would take hours at that size. `capacity_small`, in `make test`, checks every lookup against the model over all 1,024 VRFs.
- The soak tests check STASH_USED exactly only around their built stash pairs and against bounds elsewhere, because the model does not predict stash placement. The host TABLE_FULL case uses a closed set of four rows.
- CI time: the clean-clone run of `bash .ci/run` takes 36 min 39 s, over the aim of 30 minutes, with a layout running beside it. The suite and the mutants, which run side by side, are the longest targets (2,193 s and 1,872 s).
- In CI the suite runs once, on the coverage builds, so a fault that showed only in a plain build would reach CI through the mutant lane's unchanged runs (random 6, registers 1, host_vs_prefix 1) alone. The route update bench is about 190 MB of C++ with coverage, most of it the bench's backdoor reads inlined at every call.
- Inside fhd_rupd the walk's results (prefix level, node address, child and result bases, skip stop, survivor and about 15 more) go to the sequencer and the skip unit as flat port lists, and the layout wrappers of the engine's parts repeat them, so the same lists stand in several files. One interface for the walk's results would remove the repetition.
- `fhd_aupd.sv` has a local `stash_wr_ack` that nothing reads, and at reduced size the trie keeps 867 address pipeline registers that nothing reads until the layout flow removes them.
