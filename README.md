# Figurehead-FIB

Figurehead-FIB (`fhd_top`) is a route and ACL lookup engine for a provider-edge router. It returns one longest-prefix route and one ACL verdict for every packet key, five keys in every six cycles of one 360 MHz clock (300 Mpps), at a fixed latency of 40 cycles. Tables change while lookups run, through a command stream, and every table lives in single-port SRAM.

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

- Lookup pipeline of 40 cycles: VRF root table, 11-level tree-bitmap trie with stride 6 (IPv4 /0 to /32, IPv6 /0 to /66), result memory read once per lookup, IPv6 /128 host routes overriding the trie, ACL tuple-space search over 16 cuckoo banks and a 64-entry stash with 64 port-range checkers, priority resolve (higher priority, then lower rule ID).
- Slot arbiter: `key_ready` low one cycle in six, and every memory's sixth cycle reserved for updates.
- Every command on a 64-bit AXI4-Stream, with completions on a second stream: route insert, replace and delete with copy-on-write into fresh blocks, one publishing write per command and a 48-cycle publication fence; host-route insert, replace and delete; ACL rule insert and delete by tuple, masked key and range references; tuple-mask writes with the IPv6 partner rules; range-checker writes; NOP; every refusal status.
- Cuckoo inserts with a breadth-first search over at most 128 buckets and moves of at most 32 steps, copy before clear, stash spill and refill on delete.
- Size-class allocator with bump pointers, split on fallback, a 64-cycle deferred-free queue, a delete reserve per size class and a retry before NO_SPACE.
- AXI4-Lite registers: identification, control, status, interrupts, lookup and command counters, occupancy, free words per pool, longest update time. The C header is `sw/fhd_regs.h`.
- Reset sweep of the root table, host table and ACL memories while `key_ready` and `s_cmd_tready` stay low.

The port and register behaviour is specified in `doc/interface.rst`, and the design is described in `doc/architecture.rst`.

## Using it

```
make lint     # Verilator -Wall and slang on the shipped build
make elab     # Yosys elaboration: no latch, loop, undriven or multiply driven net
make test     # unit testbenches and the top-level suite
make synth    # full-size synthesis with the OpenROAD flow on ASAP7 (outside CI)
make capacity # route capacity runs at CAPACITY_SCALE percent of the rated tables (outside CI)
```

CI runs `bash .ci/run`, which calls `make lint`, `make elab` and `make test`. The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang and, for `make synth`, OpenROAD-flow-scripts in `$FLOW_HOME`.

## Measured results

The figures below were measured in this repository's own runs. Each names the make target and test that printed it.

| Figure | Requirement | Measured | Target (test) |
| --- | --- | --- | --- |
| Lookup rate | 297.6 Mpps | 300 Mpps: 200,000 keys in 240,000 cycles at 360 MHz, no result differing from the model | `make test` (linerate) |
| Lookup latency | 44 cycles or less | 40 cycles on every result of every test | `make test` |
| Route update time at full lookup load | mean 400, max 2,000 cycles | mean 114, max 674 over 1,000 updates on 2,500 routes | `make test` (route_latency) |
| Update of a full 127-entry level-10 array | 2,000 cycles | 1,640 cycles | `make test` (route_corners) |
| ACL slot occupancy at the first stash spill, 8 IPv4 tuples | 85% | 87.3% | `make test` (acl_occupancy) |
| ACL slot occupancy at the first stash spill, 4 IPv6 tuples | 85% | 86.8% | `make test` (acl_occupancy) |
| Host routes loaded before the first TABLE_FULL | 32,768 | 32,768 with no refusal | `make test` (unit testbench of fhd_aupd, seed 1) |
| Node and result SRAM bits per route at 90% of rated capacity | 96 | Not met: the generated table does not fit the node memories (see known issues) | `make capacity CAPACITY_SCALE=10` |
| Worst setup slack at the slow corner, 360 MHz, after synthesis and before placement | 0 or more | -3,928 ps (not met, see known issues) | `make synth` |
| Cells after synthesis, including SRAM macros | | 776,036, of which 645 macros (581 fakeram7_2048x39, 64 fakeram7_256x256) | `make synth` |

## Known issues

Each line is a failing check, a missed target, or a part not yet built.

- Route capacity: on the length mix and clustering rule of the capacity test, the 90 percent table needs more words than trie levels 1, 2, 3, 5, 6 and 7 hold (level 2, for example, needs 10,573 words against 2,720 free), so `make capacity` reports NO_SPACE refusals (1,166 of 29,491 inserts at 10 percent scale, where the many small VRFs already exhaust level 2). The per-level split of the node memories has not been rebalanced, and the 96-bit figure of merit is not met. The full-scale runs take about an hour each and have not been completed.
- Timing: after synthesis the slow-corner worst setup slack is -3,928 ps. The worst path runs from the allocator's link-word write through the update port multiplexers to the write data of the 180 macros of the result memory, unbuffered before placement. Update write data and addresses must be registered near the memories, and the tile select of the deep memories must be registered. No layout has been run (there is no `make pnr` target yet), and the fast corner has not been timed.
- Area: the 64-entry stash compare synthesizes to about 380,000 cells, half of the logic, because each entry selects its tuple's 312-bit mask through an 8-to-1 multiplexer. Synthesis takes about 70 minutes, most of it in that module.
- The ACL occupancy margin is thin: over eight seeds of the fhd_aupd unit fills (`make -C dv/unit/aupd run SEEDS='1 2 3 4 5 6 7 8' FILL_SEEDS='1 2 3 4 5 6 7 8'`), the lowest first-spill figure is 85.7 percent for IPv4 and 85.6 percent for IPv6.
- Mutation testing is not in place: no mutant table has been drawn or committed and no mutant runs in CI, although the units' own tests pass.
- The `coverage` and `formal` targets are not built yet, so no line, branch or cover-point figure and no SymbiYosys proof exists. The invariants are checked only by concurrent assertions in simulation.
- The before-or-after check accepts any table state up to the last command whose final beat was received, because several commands can wait in the buffers. A result that shows a command early, within that window, would not be caught.
- The capacity test checks bulk loads through completion status, the route counters and 2,000 spot lookups, not through the reference model, which would take hours at that size.
