Design review findings
======================

The plan of Figurehead-FIB was reviewed against its requirements before the RTL was written, by working concrete cases through it: operations that meet on the same state, full tables, errors and resets in mid-operation, and the budgets recomputed. A second set of cases came from a later reading of the plan, a third from the changes that added the level-7 /48 bitmap, the registered memory tiles and the stash mask copies, and a fourth from the change that added skip rows, the registered result pointer and the unit-by-unit layout. Each finding that held is listed below with its fix, the test or run that covers it, and that test's current result. Tests named in backquotes run in ``make test`` unless the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 28 7 26 22 17

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
     - Current result
   * - A route insert publishes a node, and a /0 replace about 15 cycles later rewrites a result word in place. A lookup that read the old node before the insert and the result memory after the replace returns the new /0 next hop, which no table state held. A host or ACL insert followed by a route replace does the same.
     - High
     - Publishing writes of successive commands are at least 48 cycles apart (``fhd_ctl`` fence), so a lookup overlaps at most one. The scoreboard checks each whole result against one table state.
     - ``route_corners`` (route insert then /0 replace, host insert then /0 replace, ACL insert then route replace, lookups in every ready cycle), ``acl_host_order``, ``publish_fence`` (a range-checker write ahead of a /0 replace, which catches the fence forced open in ``make planted``), the fence assertion in ``fhd_ctl_chk``
     - Pass. The fence is also proved by ``make formal`` (fhd_ctl_order).
   * - With the result pool full, an insert gets NO_SPACE and a following delete of a route from a 32-entry array also fails, because it needs a fresh block of the next smaller class. Software can no longer free space.
     - High
     - One reserve block per size class in pools 1 to 11, for deletes only, refilled from the delete's own released block. NO_SPACE is an insert-only status.
     - ``route_alloc_limits`` (deletes from arrays of every class after NO_SPACE), the ``dv/unit/rupd`` small-pool test, the no-NO_SPACE-on-delete assertion in ``fhd_alloc_chk``
     - Pass
   * - With class 10 empty, a 9-entry array receives a 12-word block. Freed later as class 10 (its size follows from the bitmaps), two words are lost, and under churn every pool leaks.
     - High
     - Split on fallback: the head goes to the request and the tail back to the free lists in class-sized pieces. Free, allocated, deferred and reserve words always add up to the pool size.
     - Word-balance assertion in ``fhd_alloc_chk``, ``route_churn`` (POOL_FREE against words in use computed from the table), the allocator bench in ``dv/unit/rupd``
     - Pass. Word balance and single ownership also proved to depth 12 by ``make formal`` (fhd_alloc_own).
   * - Tuple 1 gets an IPv4 mask, then tuple 0 an IPv6 mask, then rules go into both on the same row. The IPv6 rule overwrites the IPv4 rule or is decoded as one.
     - High
     - An IPv6 mask on tuple 2k claims 2k + 1. TUPLE_BUSY if 2k + 1 is configured or used, BAD_TUPLE for commands naming 2k + 1 while 2k is IPv6 and for IPv6 masks on odd tuples.
     - ``tuple_rules``, ``tuple_change``
     - Pass
   * - With every level-0 root in use, the last IPv6 route of a VRF is deleted and a new one inserted at once. The freed root is still in the deferred-free queue, so the insert gets NO_SPACE with room in the table.
     - Medium
     - Before reporting NO_SPACE, wait for the deferred-free queue to release blocks of the pool and try again.
     - ``route_alloc_limits`` (level 0 full, delete and re-insert at once), ``dv/unit/rupd``
     - Pass
   * - Two ACL rules with the same masked key and different port-range references. The second insert gets EXISTS, and a delete cannot say which rule it means.
     - High
     - A rule is identified by tuple, masked key and both range references, and the delete carries them. At most four such rules fit one tuple's buckets and the rest go to the stash.
     - ``acl_ranges``, ``acl_ranges_delete``
     - Pass
   * - On the plan's first capacity mix, IPv6 routes placed at random under a /32 need far more level-7 and level-1 nodes than the memories hold.
     - High
     - The length mix and clustering rule are fixed before sizing, with consecutive assignment inside clusters, and level sizes follow measured pool use. Level 1 was enlarged.
     - The capacity test (``make capacity``), outside CI. See the README for the figures measured.
     - Met: 94.14 bits per route at the declared sizes, resized for merging (82.88 needed by the canonical trie). At the declared sizes the block loads the full rated table in prefix order with no refusal (``make capacity``, seed 1).
   * - A random-order bulk load leaves many blocks stranded on the small size-class lists, about 70,000 result words.
     - Medium
     - Free blocks of the node pools merge on release. The result pool does not strand enough to refuse (see the result-pool finding below).
     - The capacity replay (``make capacity CAPACITY_ARGS=+replay``) and ``make capacity`` at full scale, outside CI
     - Met: at the declared sizes the block refuses nothing in the random-order load of 294,912 routes and in the 32,768 churn pairs after it (``make capacity``, seed 1), and the replay refuses nothing on seeds 1 to 3
   * - At 85 percent ACL occupancy the eight IPv4 tuples hold 8,704 rules, more than a 13-bit rule ID can name.
     - Medium
     - 14-bit rule ID and 183-bit slots.
     - ``acl_occupancy`` and ``acl_fill`` with unique rule IDs
     - Pass for the rule ID, which names every rule of the fills. The occupancy target itself is missed for both families (see the search finding below).
   * - Priority resolve over 96 candidates needs seven compare levels, and three 2.78 ns stages hold only six.
     - Low
     - Resolve takes several cycles after the compare (three since the stash is reduced to four candidates while the rows are read), and the latency stays within the limit.
     - ``make synth`` at 360 MHz (see the README for its slack)
     - Pass before placement: +705 ps worst setup slack at the slow corner in ``make synth``
   * - An ACL rule of an IPv4 tuple whose mask keeps only protocol and port also matches an IPv6 packet with the same protocol and port, because the masked addresses are zero on both sides. A host route likewise matches an IPv4 key whose padded address equals it.
     - High
     - A tuple's rules, in the memories and in the stash, match only keys of the tuple's family, and a host route matches only IPv6 keys.
     - ``acl_ranges`` (family isolation), ``host_vs_prefix``
     - Pass
   * - Each insert-delete flap of a route in a 7-route node takes 8 fresh words from the bump region and leaves a 7-word and a 1-word free block, because the delete takes the reserve and the old block is split to refill it. About 9,000 flaps empty the bump region, and later inserts get NO_SPACE with most of the pool free.
     - High
     - Deletes take ordinary free blocks first and the reserve only when none fits. Released blocks return whole to their class, and a request waits for a block of its exact class that is about to be released instead of taking fresh words.
     - The 2,000-flap loop in ``dv/unit/rupd`` (no bump growth, POOL_FREE back to its start), ``route_churn`` (fails on any NO_SPACE)
     - Pass
   * - With the stated length mix at the full rated 327,680 routes, the expected node count exceeds the rows of the node memories and the 28.3 Mbit budget, so banks tuned at 90 percent load could refuse routes below the rating.
     - High
     - Level-7 nodes carry a /48 bitmap, so a /48 no longer takes a level-8 node. Chains of nodes with no prefix and one child are stored as skip rows, and the memories are sized from the peak pool use of a full prefix-order load of the canonical trie.
     - The capacity test (``make capacity``), outside CI, and ``capacity_small`` in CI. See the README for the figures and their status.
     - Met: 94.14 bits per route at the declared sizes, resized for merging. All 327,680 routes of the rated table load in the block in prefix order with no refusal, the words in use equal to the canonical trie in every pool (``make capacity``).
   * - Near 85 percent ACL occupancy a random walk of 32 moves fails in a few percent of inserts, so several rules spill to the stash before the target, and a host-table fill to its rating can meet TABLE_FULL.
     - Medium
     - The search is breadth-first from both buckets over at most 128 buckets, with paths of at most 32 moves, and a free flag per ACL bucket lets it recognize a free bucket without reading it. Without the flags one IPv6 fill spilled at 84.5 percent.
     - ``acl_occupancy``, ``acl_fill``, ``unit_aupd_occupancy_v4`` and ``unit_aupd_occupancy_v6`` (draws 1 to 1,000 in the reference model), the fills of ``dv/unit/aupd`` (draw 1 against the block, and a host fill to 32,768 routes without TABLE_FULL)
     - Missed for both families. Over draws 1 to 1,000 the first spill comes at 83.06 percent at the lowest for IPv4 (mean 86.69 percent, 44 draws under 85 percent) and at 83.40 percent for IPv6 (mean 87.21 percent, 22 draws under 85 percent). With lists as long as a way, 3 IPv4 draws and 1 IPv6 draw still spill under 85 percent, so the rows per tuple limit the figure as well as the search. The host fill meets no TABLE_FULL.
   * - Result pool full, no free block of class 4 or larger. A delete shrinks a 5-entry array to 4 and takes reserve class 4, and its class-5 block is released to list 5. An insert growing 3 to 4 entries splits that block. The next 5-to-4 delete finds no class-4 block, an empty reserve and no release queued, and waits for ever.
     - High
     - A delete that takes reserve class k marks the block it unlinks, and on release that block's first k-class words refill the reserve and the rest go to the free lists.
     - ``alloc_reserve_refill`` (this sequence at a full node pool 10, the second delete completing OK), the same sequence on a 1,000-word result pool in the allocator bench of ``dv/unit/rupd``, the reserve assertions in ``fhd_alloc_chk``
     - Pass. Refill timing also proved to depth 68 by ``make formal`` (fhd_alloc_release), and no deferral finding the queue full proved without bound (fhd_alloc_defer_room).
   * - Memories sized at the prefix-order peak. A random-order load of the same table strands many small blocks, so inserts get NO_SPACE below the rating.
     - Medium
     - The rated capacity is stated for the documented mix loaded in prefix order. Random-order and churn loads at 90 percent are measured, and a refusal is listed. No merging is added.
     - ``make capacity`` (random-order and churn phases print the figure, stranded words and refusals), outside CI
     - Fixed by merging free blocks (the findings below), with the pools resized from the replay. Replay at the declared sizes: no refusal in the prefix-order load, the random-order load or its churn, on table seeds 1 to 3. Before merging the block refused 11,758 of 294,912 inserts in random order and 17,306 of 32,768 in churn. With merging, at full scale, it refuses none in either (``make capacity``, seed 1)
   * - The result pool's only free block is of class 127. An insert takes a one-entry result block, splitting the 127, and then fails at level 8. It completes NO_SPACE with the tables unchanged, but the 127-word run is gone and a later 126-to-127 insert is refused.
     - Low
     - An insert asks the allocator whether every pool can supply its block before it takes or splits anything.
     - ``alloc_check_first`` (the sequence above through commands on node pools 9 and 10, every POOL_FREE read back after the refusal, then the large insert), and the same sequence on a 1,000-word result pool in the allocator bench of ``dv/unit/rupd``
     - Pass
   * - The host ways have 10,240 rows. A sweep that wrote only in the update cycle would take 61,440 cycles, and an access in the first cycle after the stated sweep end would be refused.
     - Low
     - The sweep owns every cycle of the swept memories, 10,240 cycles in all.
     - ``reset_traffic`` (an access on every port in the first cycle after each sweep), ``reset_pending`` (reset with responses and completions held), the swept-row read assertion in ``fhd_bank_chk``
     - Pass
   * - Synthesis at full size found update-engine logic running through the port multiplexers to the pins of the result memory's 180 tiles in one cycle (slow-corner slack -3,928 ps before placement).
     - High
     - Every memory registers its requests in copies beside each group of at most eight tiles and registers read data per group, with the port multiplexer in front. The lookup latency grows from 40 to 43 cycles, and each trie level keeps three.
     - ``make synth``, outside CI (see the README)
     - Pass before placement: +705 ps at the slow corner in ``make synth`` (was -3,928 ps). The units with tiles are laid out at the reduced size, and of those only fhd_key has passed (see the README).
   * - The 64-entry stash selected its tuple's 312-bit mask through an eight-way multiplexer per entry and was about half of all logic.
     - Medium
     - Each stash entry keeps its own copy of its tuple's mask, written with the entry. The copy stays exact because a mask changes only while its tuple is empty.
     - ``dv/unit/acl`` (mask copies checked), ``make synth`` (stash cell count)
     - Pass in simulation. The stash synthesizes to 258,534 cells, still the largest module (``make synth``).
   * - Every level's next address leaves a count and add and must reach every tile group of the next memory in the same cycle, not only the level-10 pointer into the result memory. At full size level 4 spreads over two groups and the result memory over 22, and once the result pointer takes the 44th cycle no latency is left for the others.
     - Medium
     - The result memory, the widest spread, keeps the 44th cycle for its request (registered pointer). The design guide gives every memory's group count and estimated tile span at full size, and the README's known issues name the request paths that no layout here measures.
     - ``make synth`` at full size, the memory table of the design guide, the README's known issues
     - Open: ``make synth`` passes before placement on the present RTL (+705 ps at the slow corner), but no full-size layout exists to measure the wires
   * - Node P at level 3 has no prefix and two children, A and a skip row B, and a skip row at level 1 points to P. Deleting the last route under A copies P's child array without A into a fresh block, then merges the chain by rewriting the level-1 skip row to point past P. The copied block is never linked or freed, so churn drains the pool. The merge rule also applied to level-0 roots.
     - Medium
     - A merge does not shrink the emptied node's child array first. A surviving skip row is absorbed, a surviving regular node that shared a block is copied into a fresh one-row block, and roots never merge. Every unlinked block goes through the deferred-free queue.
     - ``route_skip_merge`` (this case and its mirror with a regular surviving child, every POOL_FREE compared with the canonical trie after the release), the same cases and a churn phase with rows counted per level in ``dv/unit/rupd``
     - Pass
   * - An insert whose prefix ends at the last level of a chain makes a node with one child, the chain's target. Copying the target anyway spends a block, a read, a write and a deferred free, and refuses the insert with NO_SPACE when that level's pool is full.
     - Low
     - The target is copied only when the new node gets a second child. A node with one child points at the target's own block.
     - ``route_skip_split`` (this insert with the target level's pool full, completing OK), the same case in ``dv/unit/rupd``
     - Pass
   * - The plan gave a 40-cycle latency in one place and spent cycles up to 44 in another, so the fence argument and the specification could disagree.
     - Low
     - One figure, 44 cycles, with every added register in the pipeline table, and the fence argument stated for a 44-cycle lookup against the 48-cycle fence.
     - ``regs_header`` (the specification's latency, the register header and every result), ``publish_fence``
     - Pass
   * - The requirements describe a node as two bitmaps, a child base and a result base. A skip row holds none of them, and the plan did not state the departure.
     - Low
     - The design guide states the second row type and its reason: the stated node format alone needs 100.54 bits per route at its declared sizes, over the limit of 96.
     - The capacity figure with skip rows (``make capacity``), this table
     - Pass: 94.14 bits per route at the declared sizes, 82.88 needed by the canonical trie (see the README)
   * - A one-entry result array is released beside a live result. A result word is a 20-bit next hop in which every value is legal, so no free marker exists and a size and two links cannot fit. Any encoding chosen is also a next hop that some insert writes, and the block above would then merge a live result.
     - High
     - Only the node pools of levels 1 to 10, whose rows have room, tag their free blocks and merge. The result pool keeps its singly linked class lists and does not merge, unless the replay of the capacity load extended to churn shows it refusing.
     - The capacity replay extended to churn with refusals by pool, and ``make capacity`` at full scale, both outside CI
     - Replay run: at the declared sizes the result pool refuses nothing in the load or the churn, so it does not merge. With unbounded pools, merging would lower the churn peak by about 171 Kbit, less than the 345 Kbit that a marker bit per result row costs. The block's full-scale churn refuses nothing in the result pool either (``make capacity``).
   * - A release of block A reads the free block B above it. Before its writes, an insert in the same pool pops B, copies its array into B and publishes. The release then writes a merged tag over B's last word and lists the merged block, so a live row is overwritten and the words are handed out twice. The same happens at the bump pointer.
     - High
     - Each pool runs one operation at a time (a release, a take or a check) with all its reads and writes. A pool that grants an insert's check is held, and starts no release until the insert's take there or its refusal. Pools run in parallel.
     - The ownership and marker assertions of ``fhd_alloc_chk`` in every test, the allocator bench of ``dv/unit/rupd`` (releases and takes of one pool meeting under random bank grants), ``make formal`` (fhd_alloc_own, fhd_alloc_own_node)
     - Pass in the allocator bench (seeds 1 to 3, about 173,000 checks each, with merges below, above and both, bump lowerings and inner unlinks), in the top-level route tests and in ``alloc_merge_race`` (a release and an insert's take in one pool at spacings of 0 to 125 cycles, with a free neighbour above and at the bump pointer; the ports cannot show that a take landed inside the release's accesses). fhd_alloc_own passes to depth 12 and fhd_alloc_own_node to depth 20, which does not yet reach a merging release.
   * - A class-10 block holds a 9-entry array, and its unused last word still carries an old free tag of size one. Releasing the block above reads it as a free one-word block, unlinks it with stale links and lists it, so live rows are overwritten and one word belongs to a live block and to a free block. A reset leaves such tags in reserve blocks too.
     - High
     - The tag is cleared from the first and the last word of every block handed out, every reserve block carved at reset and every block that refills the reserve. A tag in the word below then proves that the block below is free.
     - The marker assertions of ``fhd_alloc_chk``, the allocator bench of ``dv/unit/rupd`` (memory planted with stale tags, a reset in mid-churn), ``make formal`` (fhd_alloc_own_node, with memory words that start with any contents)
     - Pass in the allocator bench (seeds 1 to 3), in the top-level route tests, in ``alloc_merge_stale`` (a block shorter than its class between two releases) and in ``alloc_merge_reset`` (a reset in mid-release, then churn and releases beside the reserve).
   * - A bulk load frees one result array per insert, and each release can take over 60 cycles of a busy bank, so releases fall behind, the deferred-free queue fills, and an insert waiting for a release waits behind up to 32 of them, about 2,600 to 3,800 cycles for a 127-entry array.
     - Medium
     - A command starts only when no pool has more than two releases due and not done, and its publishing write still waits for room in every pool's deferred-free queue. Each pool has a queue of its own, so releases of different pools do not wait for each other.
     - ``route_latency`` and ``route_wide_pending`` (update time at full lookup load, the 127-entry arrays at levels 7 and 10 with releases falling due), and ``make capacity`` (update time in the load and in churn), outside CI
     - ``route_latency``: 1,000 updates at full lookup load, mean 123 and max 668 cycles. ``route_wide_pending``: 127-entry arrays at levels 7 and 10 updated while releases fall due, max 1,605 cycles. ``make capacity``: mean 203.0 and max 859 execution cycles in the random-order load, update time mean 242.0 and max 842 cycles in churn at full lookup load.
   * - A drawn reserve block of class 18 ends at the pool's last row. Its release reads the word past the pool, which the memory maps to another row or which holds power-up contents in the rows that tiling adds, and merges it as a free block: a later take is granted words outside the pool and the same words twice.
     - High
     - A block that ends at the pool's last row makes no read above it. Every allocator access is asserted to stay inside its pool.
     - ``a_mem_in_pool`` and the marker assertions of ``fhd_alloc_chk`` in every test; the sequence as a directed case in the allocator bench with a bank model that wraps addresses
     - Fixed. The directed case failed before the fix (a take granted base 512 in a 512-row pool) and passed after it in a copy of the bench. The committed bench keeps a bank model that does not wrap, so no committed test shows this case
   * - The lowest reserve block is drawn by a delete while the bump pointer is short of the reserve. On its release the word below it is in the bump region, never written or holding a stale tag left when the bump pointer was lowered, and about one random word in 32 looks like a free tag.
     - High
     - A block that starts at the reserve's first word makes no read below it while the bump pointer is short of that word.
     - The marker assertions of ``fhd_alloc_chk`` in every test
     - Fixed. No test reaches a release of a drawn reserve block above an unwritten or stale word
