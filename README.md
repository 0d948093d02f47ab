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
- One allocator per pool, working side by side. In the node pools of levels 1 to 10, free blocks carry a tag in their first and last word and sit on doubly linked lists by size range, and a released block merges with free neighbours above and below and lowers the bump pointer when it ends there. Level 0 and the result pool keep singly linked class lists. Every pool has bump allocation, splitting of a larger free block, a 64-cycle deferred-free queue timed from the publishing write, a delete reserve per size class refilled from the block the delete unlinked, and a check and take that are one operation. A command starts only when no pool has more than two releases due, and a publishing write waits for queue room.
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
make synth        # full-size synthesis with the OpenROAD flow on ASAP7 (outside CI)
make pnr          # layout of the reduced-size build, or of one unit with FHD_UNIT=res (outside CI)
make pnr-synth    # the synthesis step of make pnr alone (outside CI)
make gate         # gate-level reset from unknown state and the smoke and random tests of the whole
                  # reduced netlist, or with FHD_UNIT one unit's netlist in place of its RTL (outside CI)
make capacity     # route capacity runs at CAPACITY_SCALE percent of the rated tables (outside CI)
make planted      # deliberate test bugs for the result-order checks (outside CI)
```

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang, SymbiYosys with abc, yices and bitwuzla, Icarus Verilog for `make gate`, and OpenROAD-flow-scripts in `$FLOW_HOME` for `make synth` and `make pnr`. The define `FHD_REDUCED` selects the reduced-size build (512 rows per node memory, 2,048 result words, 320 rows per host way, two ACL tuples of 160 rows, an 8-entry stash and 8 range checkers), which keeps the logic of every unit. It is used for layout, the gate-level checks and a second top-level testbench (`make tb-reduced`), on which the allocator's merge tests run against small pools. The define `FHD_FORMAL`, passed only by the ACL findability proofs together with `FHD_REDUCED`, shrinks the ACL update engine's tables further (two tuples of 10 rows, a 2-entry stash, a cuckoo search of at most 16 reads and 4 moves) and leaves its logic unchanged. The define `FHD_FORMAL_MOVE`, passed together with `FHD_FORMAL` only by the move proofs, cuts the ACL to one tuple of two rows per way and the cuckoo search to 4 reads and 2 moves, the smallest size at which an insert must move a rule, and also leaves the logic unchanged.

## Measured results

The figures below were measured in this repository's own runs. Each names the make target and test that printed it.

| Figure | Requirement | Measured | Target (test) |
| --- | --- | --- | --- |
| Lookup rate | 297.6 Mpps | 300.0 Mpps: over 200,000 keys at 5 of 6 cycles, no result differing from the model | `make test` (linerate) |
| Lookup latency | 44 cycles or less | 44 cycles on every result of every test | `make test` |
| Route update time at full lookup load | mean 400, max 2,000 cycles | mean 123, max 668 over 1,000 updates | `make test` (route_latency) |
| Update of a full 127-entry level-7 result array | 2,000 cycles | 1,585 cycles, on the merging allocator before its two release-read fixes (not rerun since) | `make test` (route_wide_array) |
| Update of a full 127-entry level-10 result array | 2,000 cycles | 1,604 cycles | `make test` (route_corners) |
| ACL slot occupancy at the first stash spill, 8 IPv4 tuples | 85% | 87.3% (85.7% lowest over seeds 1 to 3 of the unit fill) | `make test` (acl_occupancy; dv/unit/aupd) |
| ACL slot occupancy at the first stash spill, 4 IPv6 tuples | 85% | 86.8% (86.5% lowest over seeds 1 to 3 of the unit fill) | `make test` (acl_occupancy; dv/unit/aupd) |
| Host routes loaded before the first TABLE_FULL | 32,768 | 32,768 with no refusal | `make test` (dv/unit/aupd, seed 1) |
| Node and result SRAM bits per route at 90% of rated capacity | 96 | 94.14 at the declared sizes (27,763,774 bits); 134.33 padded to ASAP7 tiles (39,616,512 bits). The canonical trie of the rated table in prefix order needs 82.88 | `make capacity CAPACITY_TESTS=capacity_full CAPACITY_ARGS=+model_only` (figure block) |
| Host table bits per host route | | 198.75 (6,512,640 bits over 32,768 routes) | the same figure block |
| Node and result words in use against the canonical trie of the loaded routes | equal | equal in all 12 pools with no refusal, at 2 percent of the rated table loaded in prefix order (capacity_full) and loaded in random order at 90 percent and churned (capacity_churn) | `make capacity CAPACITY_SCALE=2` |
| Full rated table in prefix order, 327,680 routes | no refusal | Replay of the merging allocator at the declared sizes: no refusal. The block itself, with the allocator before merging and the earlier sizes: no refusal, 262,144 IPv4 and 65,536 IPv6 routes stored, words in use equal to the canonical trie in all 12 pools, 2,000 spot lookups checked against the model, 7,129,649 checks passed. Bulk load without lookup traffic, mean 205.7 and max 856 execution cycles per command, 9,316 s of simulation | `make capacity CAPACITY_TESTS=capacity_full CAPACITY_ARGS=+replay`; the block: `make capacity` (capacity_full) |
| Random-order load of 90 percent of the rated table (294,912 inserts) | no refusal | Replay of the merging allocator at the declared sizes: no refusal on table seeds 1, 2 and 3 (at the earlier sizes it refused 1,030). The block itself has not run it at full scale with merging; before merging it refused 11,758 | `make capacity CAPACITY_TESTS=capacity_churn CAPACITY_ARGS=+replay` |
| Churn after that load: 32,768 delete and insert pairs at full lookup load | no refusal | Replay of the merging allocator at the declared sizes: no refusal on table seeds 1, 2 and 3. The block itself has not run it at full scale with merging; before merging it refused 17,306 of the 32,768 inserts (update time mean 201.9, max 649 cycles) | `make capacity CAPACITY_TESTS=capacity_churn CAPACITY_ARGS=+replay` |
| Skip row split and merge time at full lookup load | within the update limits | inserts that split a skip row mean 111.7, max 168 cycles (692); deletes that merged a chain mean 95.7, max 135 cycles (271); all 16,384 updates mean 229.4, max 624, at 25 percent of the rated table in random order with 8,192 churn pairs and no refusal | `make capacity CAPACITY_SCALE=25 CAPACITY_TESTS=capacity_churn` |
| Line and branch coverage of the RTL | 90% each | line 99.6% (473 of 475), branch 99.3% (667 of 672), every cover point bin hit (cg_skip 17 of 17 included) | `make coverage` |
| Formal proofs | | 7 jobs in CI pass: 3 unbounded, 4 bounded at depths 12 to 68 (fhd_alloc_own 12, fhd_alloc_own_node 20, fhd_rupd_fence 28, fhd_alloc_release 68); 11 deeper jobs run outside CI under `make formal-long` (see below) | `make formal` |
| RTL mutants | every row killed or waived, at most two waived | 32 rows in the table after the allocator module's five rows left with their lines. Before the merges, on their own branch, 34 rows were killed and m16 waived (the module of m16 has since been replaced). The clean-clone run of the current table had killed its first 10 rows (m03, m04, m07, m13, m26, m30, m32, m36, m01, m02) with none surviving when the work landed, and had not finished | `make mutants` |
| Deliberate test bugs for the result-order checks | every one caught | 4 of 4 caught (`early_publish` and `short_fence` by publish_fence, the latter by the floor check; `short_copy` and `early_reuse` by result_order) | `make planted` |
| CI run on a clean clone | 120 minutes, aim 30 | started from the landed RTL on a machine shared with a layout run and other builds: lint passed in 112 s, elab in 805 s (two Yosys processes), formal in 463 s (7 proofs). test passed in 3,528 s (79 runs, 0 failed, the route update bench built once with coverage and the 15 allocator merge tests on the reduced bench among them). When the work landed, after 62 minutes, coverage and mutants were still running, so no figure for the whole run exists | `bash .ci/run` |
| Cells after synthesis of the reduced-size build, including SRAM macros | | 343,207, of which 40 macros; fhd_aupd 89,119, fhd_alloc 63,426, fhd_rupd 58,439, fhd_trie 46,216, fhd_acl 44,957, fhd_key 16,424, fhd_ctl 12,811, fhd_res 8,475 | `make pnr-synth` |, on the RTL before the merging allocator, the stash read port and the skip-row bound
| Worst setup slack at the slow corner, 360 MHz, after synthesis and before placement, data pins, reduced-size build | 0 or more | +1,140 ps, total negative slack 0, on the RTL before the merging allocator, the stash read port and the skip-row bound | `make pnr-synth` |
| Worst setup slack at the slow corner, 360 MHz, after full-size synthesis and before placement, data pins | 0 or more | +1,133 ps, total negative slack 0, on the RTL before the merging allocator, the stash read port and the skip-row bound | `make synth` |
| Cells after full-size synthesis, including SRAM macros | | 800,796, of which 619 macros (555 fakeram7_2048x39, 64 fakeram7_256x256). By unit: fhd_acl 330,982, fhd_aupd 191,803, fhd_alloc 64,160, fhd_key 61,115, fhd_rupd 58,598, fhd_trie 58,426, fhd_res 19,617, fhd_ctl 12,730. The ten largest modules without their kept submodules: fhd_acl_stash 241,160, fhd_alloc 54,964, fhd_aupd_rows 50,458, fhd_aupd_stash_scan 49,027, fhd_aupd_free_map 30,200, fhd_acl_match 28,228, fhd_aupd_search 25,953, fhd_rupd 24,369, fhd_key_cfg 19,302, fhd_aupd 16,438 | `make synth` |, on the RTL before the merging allocator, the stash read port and the skip-row bound
| Run time and peak memory of full-size synthesis | | 2 h 1 min wall on a machine shared with other work (about 3,380 s of CPU), peak 3.0 GB | `make synth` |
| Layout of fhd_res at 360 MHz, reduced size, both corners | every net routed, no DRC, no negative slack | passes: 8,797 cells after synthesis with 9 tiles, 27,979 um2 of cells (73 percent of the core, die 206 by 194 um), 0 of 15,328 nets unrouted, 0 router DRC violations, setup +573.2 ps at WC and +860.3 ps at BC, hold +30.7 ps at WC and +5.1 ps at BC. Clock arrival at WC: tiles 279.0 to 330.1 ps (mean 294.5), flip-flops 228.2 to 384.7 ps (mean 297.9); at BC: tiles 173.4 to 239.7 (mean 188.7), flip-flops 144.2 to 262.6 (mean 192.7). 8,227 s, 8.6 GB | `make pnr FHD_UNIT=res` |
| Layout of the other units | as above | not run to the end (see known issues) | `make pnr FHD_UNIT=...` |
| Gate-level top-level test of the whole reduced netlist | passes | smoke 1 passes (5,225 checks) and random 1 passes (196,771 checks: 92,338 lookups and 2,000 commands), every unit in gates, in Verilator with one library per netlist block, on the RTL before the merging allocator, the stash read port and the skip-row bound | `make gate` |
| Gate-level top-level test with one unit's netlist | passes | random 1 passes (209,631 checks) with the netlist of fhd_res, fhd_ctl or fhd_key in place of its RTL, on RTL before skip rows in the update engine | `make gate FHD_UNIT=res`, `ctl`, `key` |
| Gate-level reset from unknown state, whole reduced netlist | every control output known after reset | passes: every control output low in reset and known in each of 3,000 cycles after it, `key_ready` up 2,047 cycles after reset, on the RTL before the merging allocator, the stash read port and the skip-row bound | `make gate` (reset, Icarus) |

The formal jobs are these. Times are wall clock of single runs on a loaded machine.

| Job | Property | Engine | Depth | Time |
| --- | --- | --- | --- | --- |
| fhd_bank_grant | every bank update request granted within six cycles, no lookup in the update cycle | abc pdr | unbounded | 7 s |
| fhd_ctl_order | every received command completes exactly once, in order, within a bound, and publishing writes are at least 48 cycles apart given engines that publish only while the fence is open, with the reset sweep shortened to 16 rows by a parameter that only the harness sets | abc pdr | unbounded | 276 s |
| fhd_rupd_fence | the route engine publishes only while the fence is open and only in the cycle its bank write is granted, its walk reads only the root table and node levels 0 to 10, and a command that completes BAD_ROW writes nothing, with node memories that return any word | smtbmc yices | 28 | 145 s |
| fhd_alloc_own, fhd_alloc_own_node | no word handed out twice while held or deferred, free plus allocated plus deferred plus reserve words equal the pool size, and (level-4 pool) no tag in the first or last word of a block held, deferred or in reserve, with memory words that start with any contents (one 24-word pool, release delay 4, queue depth 2) | abc bmc3 | 12, 20 | 172 s, 167 s |
| fhd_alloc_release | no block falls due before 64 cycles after its publishing write, and every block falls due by then | abc bmc3 | 68 | 37 s |
| fhd_alloc_defer_room | no deferral finds a pool's deferred-free queue full, given that publishing waits for room | abc pdr | unbounded | 920 s |
| fhd_alloc_own_long (`make formal-long`) | as fhd_alloc_own | smtbmc yices | 20 | not run |
| fhd_rupd_reach_long (`make formal-long`) | covers: the publishing write of a skip row split and of a merge into a regular node | smtbmc yices | cover, 44 | both reached at step 43, 371 s |
| fhd_rupd_fence_long (`make formal-long`) | as fhd_rupd_fence, deep enough for a split or a merge | smtbmc yices | 44 | 3,927 s |
| fhd_aupd_findable_long (`make formal-long`) | a chosen IPv4 rule of tuple 0 is in one of its buckets or in the stash in every cycle until a delete of it is accepted, from a loaded table that the solver chooses under the assumptions listed in its .sby file, at the `FHD_FORMAL` sizes | smtbmc bitwuzla | 19 | 1,370 s |
| fhd_aupd_reach_long (`make formal-long`) | covers: a stash refill of the followed rule | smtbmc bitwuzla | cover, 19 | no result within one hour on a shared machine, so the job does not pass (before the harness gained its scenarios, a run reached the refill at step 18) |
| fhd_aupd_spill_reach_long (`make formal-long`) | covers: the followed rule spilled into the stash by its own insert, from a start table of full buckets | smtbmc boolector | cover, 27 | reached at step 26, 316 s |
| fhd_aupd_spill_findable_long (`make formal-long`) | findability, as above, from the spill job's start table and first command | smtbmc boolector | 27 | 1,928 s |
| fhd_aupd_move_reach_long (`make formal-long`) | covers: the followed rule moved whole to its other way by an insert that can succeed only by that move | smtbmc boolector | cover, 40 | reached by step 39, 629 s |
| fhd_aupd_move_findable_long (`make formal-long`) | findability through that move | smtbmc boolector | 40 | not completed (see the known issues) |
| fhd_aupd_pair_reach_long (`make formal-long`) | covers: at the `FHD_FORMAL_MOVE` sizes, the followed rule moved whole to its other way by a single insert that can succeed only by that move | smtbmc boolector | cover, 36 | reached at step 35 (the rule written to way 1 at step 26 and cleared from way 0 at step 33, the engine idle again at step 35), 577 s |
| fhd_aupd_pair_findable_long (`make formal-long`) | findability through that move, and at idle no request, read or search of the command left and a consistent table, under the assumptions listed in its .sby file | smtbmc boolector | 36 | not completed: in separate runs of the same harness and assumptions, every assertion held at steps 0 to 21 (bitwuzla, which then passed 4 GB), 22 to 26 and 29 to 31 (boolector, each run from step 0 and checking only its own steps, without presat), and steps 27, 28 and 32 to 35 were still being checked when the runs were stopped |

The times of the CI jobs come from single runs (`make formal-<job>`) on a machine loaded with other work.

Each property is also a concurrent assertion in the bound checkers (`rtl/chk/`), which run in every simulation.

## Known issues

Each line is a failing check, a missed target, or a part not yet built.

- Route capacity with the merging allocator is shown only by the testbench's replay of the capacity loads (`CAPACITY_ARGS=+replay`), which follows the specified allocation order, split and merging at word level: at the declared sizes it refuses nothing in the prefix-order load of the whole rated table, the 90 percent random-order load and the churn after it, on table seeds 1, 2 and 3. The block itself has not run `make capacity` at full scale since merging was built, so no block figure exists for those loads, their update times at full lookup load, or the 127-entry arrays at levels 7 and 10 with releases pending. The replay runs one command at a time and finishes every release before the next command, while the block releases 64 cycles after publishing with several commands in flight, so the replay is optimistic and the declared sizes hold no margin for that difference. Its churn draws its own pairs by the test's rule, so it is not the block's exact sequence.
- Allocator area: fhd_alloc is 80,339 cells at reduced size (`make pnr-synth FHD_UNIT=alloc`), over the 40,000 at which a unit must be split for layout and over the 63,426 of the allocator before merging. Every node pool's allocator is about 7,000 cells of flop list heads, reserve addresses and port multiplexers. Sharing one merging engine among several pools was not tried.
- Allocator timing: the unit wrapper of fhd_alloc misses 360 MHz at the slow corner after synthesis by 15 ps (total negative slack -21 ps, data pins) on a path from the route engine's size class through a node pool's address selection to its memory request, with 833 ps of port delay on each side (`make pnr-synth FHD_UNIT=alloc`). The whole reduced and full-size builds have not been synthesized since the change.
- Level 0 has no spare row at the rated table: every one of the 2,048 roots is in use once every VRF and family holds a route.
- Layout: only fhd_res has been laid out clean. Its tiles and flip-flops share one clock tree (`-no_insertion_delay`, leaf groups of at most 10 sinks within 20 um, the upper tile of each stack flipped so a way's clock and address pins meet, and a band of rows joining the two channels, all in `syn/config.mk` and `syn/fhd_macro_place.tcl`), yet the flip-flop tree still spreads about 160 ps at WC, the flow inserted 1,656 hold buffers after clock tree synthesis and 285 after global routing, and hold at BC is +5.1 ps against the tiles' 50 ps hold time. fhd_ctl was started with the same settings and stopped before it finished, to free the machine. The earlier fhd_ctl runs did not finish detailed routing (best global-route figures: setup +774.0 ps at WC and +932.5 ps at BC, hold +54.2 and +32.8 ps).
- Layout not run: fhd_key, the two halves of fhd_trie (levels 0 to 5, 24,355 cells with 12 tiles, and levels 6 to 10 with the best-match register, 22,552 cells with 10 tiles; `syn/fhd_trie_head_layout.sv` and `syn/fhd_trie_tail_layout.sv`), the two parts of fhd_acl (the stash alone and the rest; their wrappers have only been elaborated), and the three parts of fhd_aupd (`syn/fhd_aupd_rows_layout.sv` 39,629 cells, `fhd_aupd_path_layout.sv` 31,775 and `fhd_aupd_stash_scan_layout.sv` 4,436, leaving about 12,500 cells of fhd_aupd's own logic, sequencer and hashes unwrapped). fhd_alloc (80,339 cells) is not split yet. fhd_rupd (62,091 cells through `syn/fhd_rupd_layout.sv`) is split into five parts, each synthesized alone through its wrapper (`make pnr-synth FHD_UNIT=rupd_seq`, and likewise `rupd_walk`, `rupd_skip`, `rupd_ports` and `rupd_blocks`), and none has been laid out. Their 71,738 cells are 9,647 more than the whole engine's, and 8,151 of those are BUFx2 buffers that the parts add at their ports. A few paths cross two parts with no register between them (the block keeper's block base through the sequencer's copy address to the bank ports), so each part's port budgets time them in pieces that do not add up to one cycle. The trie and ACL wrappers repeat a little wiring from their units, so they can drift from the RTL. The fhd_aupd rows part has 8,603 port bits, far more than the pin edge that crowded fhd_ctl.
- Request wires not measured: every node memory takes its lookup request from the previous level's count and add in the same cycle (level 5, two groups over 15 tiles at full size, is the widest), and the result memory's request crosses 22 groups over 171 tiles in the cycle after the registered pointer. The slot broadcast to every bank is unmeasured too. No full-size layout exists, and the design guide gives only tile-outline estimates.
- Full-size synthesis (`make synth`) took 2 h 1 min of wall time on a machine shared with other work, over an hour.
- Gate-level test: the whole reduced netlist runs without timing, with two-state cell models taken from the Liberty functions and no SDF, and only seed 1 of smoke and random has run on it, so X propagation is checked only by the Icarus reset run. `make gate` builds its 22 block libraries one after another, about 32 minutes on a shared 8-core machine. The unit runs (`make gate FHD_UNIT=res`, `ctl`, `key`) used netlists of earlier RTL and were not repeated.
- Formal, route fence: `fhd_rupd_fence_long` runs the fence property to depth 44, where a split and a merge into a regular node publish (`fhd_rupd_reach_long`), with no assumption on what the node memories return. A merge through a surviving ancestor was not reached within 44 steps.
- Formal, ACL findability through a cuckoo move: findability is checked at the `FHD_FORMAL_MOVE` sizes by `fhd_aupd_pair_findable_long` to a depth of 36, which holds the whole move of its cover trace (`fhd_aupd_pair_reach_long`, the rule cleared from way 0 at step 33). That proof did not complete: steps 27, 28 and 32 to 35 were not checked, which include the steps at which the two writes of the move take effect in the cover trace (27 and 34), and the steps that did pass were checked in separate runs rather than in one run of the job. The proof is bounded and narrow. It follows one insert that can succeed only by moving the followed rule one step, from a start table that its .sby file narrows, with rules that differ by their DSCP key alone. Two-step moves, a move stretched past step 35 by withheld grants, and commands after the first are not covered. No unbounded proof was reached: k-induction would need a depth past the longest command, and past step 20 each step took the solvers several minutes. The jobs at the `FHD_FORMAL` sizes below were last run before the stash gained its read port and were not rerun.
- Formal, ACL findability: through a spill, findability is proved to depth 27 (`fhd_aupd_spill_findable_long`), but only from that job's narrowed start table and first command. At the `FHD_FORMAL` sizes a move is shown only as a cover (`fhd_aupd_move_reach_long`, reached by step 39): the proof to depth 40 did not complete, because bitwuzla passed 4 GB at step 24 and yices stalled at step 2. The general job `fhd_aupd_findable_long` stays at depth 19 (it passes on this harness in 1,370 s), and its cover job `fhd_aupd_reach_long` gave no result within an hour on this harness. All run outside CI under `make formal-long`, and copy before clear is otherwise checked by the assertions of `fhd_aupd_chk` and `fhd_aupd_formal_chk` in simulation. The harness cuts the free map's reset by a netlist edit, so a restructured `fhd_aupd_free_map` breaks the jobs loudly.
- Formal, allocator: the ownership proofs stay bounded (fhd_alloc_own to depth 12, fhd_alloc_own_node to depth 20 in `make formal`) and follow one pool. At depth 20 the node-pool proof does not reach a merging release, so merging and the tag properties are checked only in simulation (`fhd_alloc_chk`, the allocator bench and the merge tests); depth 24 gave no result in about 40 minutes, and `fhd_alloc_own_long` (depth 20) has not run. The two faults found by reading the merging allocator (a read past the pool's last row, and a read below the lowest reserve block into the bump region) were not found by any proof or committed test before they were fixed.
- Mutants: the five rows drawn on the allocator module that the per-pool allocators replaced left the table because their lines are gone, and no rows have been drawn on the new allocator's lines yet.
- `fhd_aupd_formal_chk` follows IPv4 rules only, one at a time, because an IPv6 rule spans two tuples. Of the table checks that the move proof makes at idle, it checks in simulation only that every IPv4 rule and every stash entry is written with its own buckets. That no rule is stored twice is checked by the proofs alone.
- Result order: with the route fence forced open, the review's sequences (a node, host or ACL write followed by a /0 replace) are not caught, because their two writes meet the lookup offsets exactly and no lookup straddles them. Only a range-checker write ahead of the replace shows that fault (publish_fence). The host and ACL engine's fence cannot be seen at the ports at all, because its memories are read before every route memory, so it rests on `fhd_ctl_chk` and the `fhd_ctl_order` proof.
- The deferred-free queue's room gate is tested in the allocator unit bench and proved by `fhd_alloc_defer_room`. A top-level test cannot fill the queue, because deletes publish at most twice per 64 cycles, so defer_stress shows only balanced pools.
- An ACL insert or delete among stash rules that collide in both buckets confirms them one per cycle with a single key comparator, so it takes up to about 64 cycles longer.
- Area: the stash (`fhd_acl_stash`, 241,160 cells at full size before its read port) is 30 percent of the block. The update engine now reads a stash entry through a read port inside the stash (a one-hot AND-OR select), which took the stash search of `fhd_aupd_stash_scan` from 50,388 to 8,755 cells at full size (synthesized alone through its wrapper); the stash itself has not been synthesized at full size since, and at reduced size it grew by 5,327 cells. `fhd_alloc` keeps its list heads and reserve addresses in flops (see the allocator area above).
- The ACL occupancy margin is thin: the lowest first-spill figures over seeds 1 to 3 of the unit fill are 85.7 percent for IPv4 and 86.5 percent for IPv6.
- The capacity test checks its bulk loads through completion status, the route counters, POOL_FREE against the canonical trie and 2,000 spot lookups, not through the reference model, which would take hours at that size. `capacity_small`, in `make test`, checks every lookup against the model over all 1,024 VRFs.
- Seed coverage: beyond the seeds of `make test`, the randomized tests ran on seeds 11 to 29 for the short ones, six seeds for the long ones and two for capacity_small (186 runs, no failure). result_order and cuckoo_full make the same checks on every seed, because their seeds change only addresses.
- The soak tests check STASH_USED exactly only around their built stash pairs and against bounds elsewhere, because the model does not predict stash placement. The host TABLE_FULL case uses a closed set of four rows, not a host table of 32,768 routes, and the pool-8 fill of soak_refusals runs without lookup traffic.
- CI time: no clean-clone `bash .ci/run` of the current arrangement has run. CI now runs the suite once, on the coverage builds, and `make coverage` reports on that run's data, so the suite no longer runs a second time on plain builds. The route update bench is still the largest build: about 190 MB of C++ with coverage, most of it copies of the bench's own backdoor reads and commands that Verilator inlines at every call.
