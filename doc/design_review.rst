Design review findings
======================

The plan of Figurehead-FIB was reviewed against its requirements before the RTL was written, by working concrete cases through it: operations that meet on the same state, full tables, errors and resets in mid-operation, and the budgets recomputed. A second set of cases came from a later reading of the plan. Each finding that held is listed below with its fix and the test or run that covers it. The coverage column says whether that test exists and runs in ``make test`` today.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - A route insert publishes a node, and a /0 replace about 15 cycles later rewrites a result word in place. A lookup that read the old node before the insert and the result memory after the replace returns the new /0 next hop, which no table state held. A host or ACL insert followed by a route replace does the same.
     - High
     - Publishing writes of successive commands are at least 48 cycles apart (``fhd_ctl`` fence), so a lookup overlaps at most one. The scoreboard checks each whole result against one table state.
     - Fence assertion in ``fhd_ctl_chk`` and the before-or-after scoreboard run in every top-level test. The directed back-to-back insert and replace cases need route replace, which is not built yet.
   * - With the result pool full, an insert gets NO_SPACE and a following delete of a route from a 32-entry array also fails, because it needs a fresh block of the next smaller class. Software can no longer free space.
     - High
     - One reserve block per size class per pool, for deletes only, refilled from the delete's own released block. NO_SPACE is an insert-only status.
     - Not built yet: route delete and the reserve are listed in the README's known issues.
   * - With class 10 empty, a 9-entry array receives a 12-word block. Freed later as class 10 (its size follows from the bitmaps), two words are lost, and under churn every pool leaks.
     - High
     - Split on fallback: the head goes to the request and the tail back to the free lists in class-sized pieces. Free, allocated and deferred words always add up to the pool size.
     - Assertion on the word invariant in ``fhd_alloc_chk``. The churn test needs route delete and is not written yet.
   * - Tuple 1 gets an IPv4 mask, then tuple 0 an IPv6 mask, then rules go into both on the same row. The IPv6 rule overwrites the IPv4 rule or is decoded as one.
     - High
     - An IPv6 mask on tuple 2k claims 2k + 1. TUPLE_BUSY if 2k + 1 is configured or used, BAD_TUPLE for commands naming 2k + 1 while 2k is IPv6 and for IPv6 masks on odd tuples.
     - ``tuple_rules``
   * - With every level-0 root in use, the last IPv6 route of a VRF is deleted and a new one inserted at once. The freed root is still in the deferred-free queue, so the insert gets NO_SPACE with room in the table.
     - Medium
     - Before reporting NO_SPACE, wait for the deferred-free queue to release and try again.
     - Not built yet (needs route delete).
   * - Two ACL rules with the same masked key and different port-range references. The second insert gets EXISTS, and a delete cannot say which rule it means.
     - High
     - A rule is identified by tuple, masked key and both range references, and the delete carries them. At most four such rules fit one tuple's buckets and the rest go to the stash.
     - ``acl_ranges`` (insert and lookup). Delete one by one is not built yet.
   * - On the plan's first capacity mix, IPv6 routes placed at random under a /32 need far more level-7 and level-1 nodes than the memories hold.
     - High
     - The length mix and clustering rule are fixed before sizing, with consecutive assignment inside clusters, and level sizes follow measured pool use. Level 1 was enlarged.
     - The capacity test is not written yet.
   * - A random-order bulk load leaves many blocks stranded on the small size-class lists, about 70,000 result words.
     - Medium
     - Not fixed, because merging free blocks needs per-word tags or relocation. Stranding is measured and reported.
     - The capacity test is not written yet.
   * - At 85 percent ACL occupancy the eight IPv4 tuples hold 8,704 rules, more than a 13-bit rule ID can name.
     - Medium
     - 14-bit rule ID and 183-bit slots.
     - The ACL occupancy test is not written yet. The rule ID width is exercised by every ACL test.
   * - Priority resolve over 96 candidates needs seven compare levels, and three 2.78 ns stages hold only six.
     - Low
     - Resolve takes four cycles, and the latency stays 40.
     - Synthesis at 360 MHz has not been run yet.
   * - An ACL rule of an IPv4 tuple whose mask keeps only protocol and port also matches an IPv6 packet with the same protocol and port, because the masked addresses are zero on both sides. A host route likewise matched an IPv4 key whose padded address equalled it.
     - High
     - A tuple's rules, in the memories and in the stash, match only keys of the tuple's family, and a host route matches only IPv6 keys. Stated in the specification and built into ``fhd_key``.
     - ``acl_ranges`` (family isolation) and ``host_vs_prefix``
   * - Each insert-delete flap of a route in a 7-route node takes 8 fresh words from the bump region and leaves a 7-word and a 1-word free block, because the delete takes the reserve and the old block is split to refill it. About 9,000 flaps empty the bump region, and later inserts get NO_SPACE with most of the pool free.
     - High
     - Deletes will take ordinary free blocks first and use the reserve only when no free block fits, and released blocks return whole to their class. The churn test will fail on any NO_SPACE below rated load.
     - Not built yet (needs route delete and the reserve).
   * - With the stated length mix at the full rated 327,680 routes, the expected node count exceeds the rows of the node memories and the 28.3 Mbit budget, so banks tuned at 90 percent load could refuse routes below the rating.
     - High
     - Open. The suggested fix is a second bitmap in level-7 nodes marking /48 results, which removes most level-8 nodes. The capacity test must load the rated capacity.
     - The capacity test is not written yet. Listed in the README's known issues.
   * - Near 85 percent ACL occupancy a random walk of 32 moves fails in a few percent of inserts, so several rules spill to the stash before the target, and a host-table fill to its rating can meet TABLE_FULL.
     - Medium
     - Open until cuckoo moves are built. A breadth-first search from both buckets, with the move phase limited to 32 moves, is the planned fix.
     - The ACL occupancy test is not written yet. Listed in the README's known issues.
