Figurehead-FIB design
=====================

Figurehead-FIB is built as a fixed-latency lookup pipeline beside two update engines that share its memories. Lookups own five of every six cycles at every table memory, and the update engines own the sixth. Every table is a single-port SRAM behind one wrapper (``fhd_ram_sp``), except the ACL stash, the tuple masks and the range checkers, which are flops. This page describes the units and how they work together. The behaviour you see at the ports is specified in the interface specification (``doc/interface.rst``).

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
     - State
   * - ``fhd_key``
     - Input register, VRF root table, 64 range comparators, tuple masking, H3 hashing for the 16 ACL memories and both host ways (``fhd_h3_fold``, shared with the update engine)
     - Root table SRAM, tuple masks and range checkers in flops
   * - ``fhd_trie``
     - Eleven walk stages of three cycles each, with a level-7 stage that also reads the /48 bitmap, skip rows that pass the levels of a chain, and the registered best-match pointer
     - Node memories of levels 0 to 10
   * - ``fhd_acl``
     - Probes of the 16 ACL memories, masked compare, stash compare, priority resolve, alignment delay
     - 16 ACL memories, 64-entry stash
   * - ``fhd_res``
     - Result read, host-table probe and compare, merge and output register
     - Result memory, host table (two ways)
   * - ``fhd_rupd``
     - Route commands, with copy-on-write of child and result arrays, skip row splits and merges (``fhd_rupd_skip``) that keep the trie canonical, and one publishing write per command
     - Working registers only
   * - ``fhd_alloc``
     - Per-pool size-class free lists, bump pointers, block splitting, delete reserve, deferred-free queue
     - List heads, bump pointers, reserve, queue
   * - ``fhd_aupd``
     - Host-route and ACL-rule commands, stash placement, tuple-mask and range-checker writes
     - Per-tuple rule counts
   * - ``fhd_ctl``
     - Command buffers and decode, completion queue, AXI4-Lite registers, slot arbiter, reset sweep
     - Counters, control and status registers

Units are connected by SystemVerilog interfaces with modports (``rtl/fhd_*_if.sv``). The top level, ``fhd_top``, has flat ports only. Sizes, offsets and latencies are constants of ``fhd_pkg``, and every unit takes its timing from them.

Lookup pipeline
---------------

The cycle in which a key is accepted is cycle 0. Every memory is read by a lookup at a fixed offset from it, and the offset is the cycle in which the lookup presents its request at the memory's wrapper.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 1
     - Input register. Root table request. Range compare, tuple masking and the H3 fold of the masked ACL keys and the host key.
   * - 2
     - Bucket scaling (a shift and an add).
   * - 3
     - Requests to the 16 ACL memories and both host ways.
   * - 4
     - Root entry returns and trie level 0 is requested. The stash is compared in full.
   * - 4 + 3L
     - Trie level L is requested (L = 0 to 10). Its row returns three cycles later and is worked through in that cycle, which requests level L + 1.
   * - 5, 6
     - The stash candidates are reduced to four
   * - 6
     - ACL rows and host rows return and are compared
   * - 7 to 9
     - Priority resolve over the bank and stash candidates
   * - 37
     - The best-match pointer leaves level 10 and is registered
   * - 38
     - The result memory is requested at the best-match pointer
   * - 42, 43
     - Result word returns. Host override and merge with the ACL verdict, output register.
   * - 44
     - Result on the port

The trie key is 66 bits. An IPv4 address is placed at bit offset 5, so IPv4 /19 to /24 share one level-4 node and a cluster of /24 routes does not need one node each. Each level reads one node (63-bit internal bitmap, 64-bit external bitmap, child base, result base), finds the longest internal prefix that matches its six key bits, and, if there is one, replaces the best-match pointer with the result base plus the number of internal bits set before it. The next address is the child base plus the number of external bits set below the child index. The child index is decoded into masks one cycle before the row arrives, so the cycle after the read holds only a mask, a carry-save count (``fhd_trie_count``) and a short add on the way to the next level's request. A walk ends at the first missing child, and later levels do not read their memory. At level 10 the external bitmap marks /66 prefixes, whose results follow the internal ones. The best match travels as a pointer, so the result memory is read once per lookup.

Level-7 rows carry a third bitmap of 64 bits for IPv6 /48 prefixes, the commonest IPv6 length. Without it every /48 would need a level-8 node of its own. Bit c marks the /48 whose six bits below the node are c, and its result follows the node's internal results in bitmap order, as the /66 results do at level 10, so a level-7 result array holds up to 127 entries. A matching /48 outranks the node's internal prefixes, and the walk still goes on to level 8 when the child exists.

Skip rows
~~~~~~~~~

In a sparse trie, and most of all in IPv6 tables, many nodes are links in a chain: no prefix, no /48 bit and exactly one child. A chain of m such nodes at levels k to k + m - 1 is stored as one skip row at level k, in the place that the first of them would take in its parent's child array. Every node row has a type bit above its node fields, and the type bit is set in a skip row. Skip rows appear at levels 1 to 9 only, m runs from 1 to 10 - k, and the row that a skip row points to is always a regular node in a one-row block at level k + m. At level 7 the /48 bitmap of a skip row is zero. The skip row fields overlay the node fields as follows.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Contents
   * - [226:163]
     - /48 bitmap
     - Level 7 only, zero in a skip row
   * - [162]
     - Type
     - 1 for a skip row, 0 for a regular node
   * - [161:74]
     - Reserved
     - Ignored by lookups
   * - [73:70]
     - Levels
     - m, the number of chain levels
   * - [69:16]
     - Key
     - Child index of the chain node at level k + g in bits [69 - 6g:64 - 6g], for g = 0 to m - 1. The bits below the m used groups are zero.
   * - [15:0]
     - Target
     - Address of the regular node at level k + m

A walk that reads a skip row compares the key's six bits at each level k to k + m - 1 with the stored groups. The compare is 54 bits wide at most and runs beside the bitmap counts in the data cycle, so it adds no cycle. On a match the walk carries the target and a count of m - 1 levels to pass. Levels k + 1 to k + m - 1 see a nonzero count, do not read their memory, and pass the target on with the count decreased by one. Level k + m reads the target. On a mismatch the walk ends at level k. A skip row holds no results, so it never changes the best-match pointer, and on a mismatch the best match found above the chain stands, which is correct because the chain held no prefix. Every level keeps its three cycles, so the latency is the same whether a walk reads a chain of nodes or a skip row.

An IPv4 walk uses levels 0 to 6, so its chains end by level 6. The lookup handles every m at every level k with k + m at most 10, whatever the family.

No command writes any other skip row where a walk can reach it, but a corrupted memory word can hold one, and the free-block tag of the node pools is a skip row of zero levels. Each level therefore checks the row's level count against its own level (``skip_levels_ok`` of ``fhd_pkg``: m at least 1 and k + m at most 10) beside the key compare, and a row that fails counts as a mismatch, so the walk ends there with the best match from the levels above. Levels 0 and 10 treat any row with the type bit set in the same way. A pass count therefore never reaches past level 10, and the check is a 4-bit compare against a constant in the data cycle.

Result pointer
~~~~~~~~~~~~~~

The best-match pointer leaving level 10 is registered in cycle 37 and presented to the result memory in cycle 38. The result memory spreads over far more tile groups than any node memory (see Memory tiles and timing), so its request is given a cycle of its own instead of leaving level 10's count and add and crossing the whole tile field in the same cycle. This register brings the latency to 44 cycles.

The ACL memories are read with the host ways. Each slot candidate is compared with the key ANDed with its tuple's mask, and the two range references are checked against the range vector computed in cycle 1. The verdict then rides a delay line to the merge.

Memory tiles and timing
-----------------------

Every memory of more than 4,096 bits is built from ASAP7 fakeram tiles behind ``fhd_ram_sp``: 256-row by 256-bit tiles for memories of at most 512 rows and 2,048-row by 39-bit tiles for deeper ones. The tiles of one column are grouped eight deep. Each group has its own copy of the request registers (address, write data, enable and write enable), placed beside it, so only wire runs from those registers to the tile pins, and the lookup/update multiplexer of ``fhd_bank`` sits in front of them. Read data is registered after the multiplexer of each group. A memory of more than eight groups (the result memory) registers it again after the multiplexer across groups.

A request presented in cycle t therefore returns its read data from a register in cycle t + 3, or t + 4 for the result memory, and a write presented in cycle t lands in its tile in cycle t + 1. These latencies are the constants ``LAT_ROOT``, ``LAT_NODE``, ``LAT_HOST``, ``LAT_ACL`` and ``LAT_RESULT``, which the lookup pipeline and the update engines both use. Memories of at most 4,096 bits are flops with the same latency.

The table gives the trie and result memories of the full-size build. Rows and widths are ``LEVEL_ROWS``, ``RESULT_ROWS`` and ``level_width`` of ``fhd_pkg``, and the tile columns and groups follow from ``ram_tile_rows``, ``ram_tile_width`` and ``ram_groups``. Each group holds one copy of the request registers per column. The stacked height is the number of tiles in one column times the height of a fakeram7_2048x39 tile in its LEF outline (20.33 by 166.6 um). It is an estimate of how far a request travels if the tiles of a column are placed end to end, with no halo or channel, and not a layout.

.. list-table::
   :header-rows: 1

   * - Memory
     - Rows
     - Row width
     - Tile
     - Tiles deep
     - Columns
     - Groups
     - Stacked height (um)
   * - Level 0
     - 2,048
     - 163
     - 2048x39
     - 1
     - 5
     - 1
     - 167
   * - Level 1
     - 6,100
     - 163
     - 2048x39
     - 3
     - 5
     - 1
     - 500
   * - Level 2
     - 11,300
     - 163
     - 2048x39
     - 6
     - 5
     - 1
     - 1,000
   * - Level 3
     - 27,200
     - 163
     - 2048x39
     - 14
     - 5
     - 2
     - 2,332
   * - Level 4
     - 30,600
     - 163
     - 2048x39
     - 15
     - 5
     - 2
     - 2,499
   * - Level 5
     - 15,400
     - 163
     - 2048x39
     - 8
     - 5
     - 1
     - 1,333
   * - Level 6
     - 13,000
     - 163
     - 2048x39
     - 7
     - 5
     - 1
     - 1,166
   * - Level 7
     - 9,900
     - 227
     - 2048x39
     - 5
     - 6
     - 1
     - 833
   * - Level 8
     - 1,900
     - 163
     - 2048x39
     - 1
     - 5
     - 1
     - 167
   * - Level 9
     - 3,500
     - 163
     - 2048x39
     - 2
     - 5
     - 1
     - 333
   * - Level 10
     - 2,550
     - 163
     - 2048x39
     - 2
     - 5
     - 1
     - 333
   * - Result
     - 350,000
     - 20
     - 2048x39
     - 171
     - 1
     - 22
     - 28,489

Every node memory takes its lookup request from the previous level's count and add in the same cycle, and that request must reach every group register of the memory. Level 5, with two groups over 15 tiles, is the widest of them, and level 4 spreads over two groups of 14 tiles. The result memory, with 22 groups over 171 tiles, takes its request from the registered pointer. None of these wires has been measured at full size, because the full-size design has not been laid out.

Slots and bank ports
--------------------

``fhd_ctl`` runs a modulo-6 phase counter and holds ``key_ready`` low in phase 5. A memory requested by lookups at offset d therefore never sees a lookup in the cycle whose phase is (5 + d) mod 6, and that cycle is its update cycle. ``fhd_bank`` wraps each memory with this multiplexer and decodes the update cycle one cycle ahead from the phase broadcast, so the broadcast only feeds a register in each bank. An update engine raises a request on the memory's ``fhd_bank_if`` port and holds it until the update cycle grants it, so every request is served within six cycles. Read data returns on the port the memory's latency after the grant. Idle lookup cycles are never given to updates, which keeps the grant pattern independent of traffic.

Route updates
-------------

``fhd_rupd`` walks the trie through the update cycles exactly as a lookup would and then changes one word that lookups can reach: a node, a skip row, a result word or a root table entry. Every new or changed array is first built in freshly allocated memory that no lookup can reach, and the single publishing write links it in. The blocks that the publishing write unlinks go to the deferred-free queue of ``fhd_alloc`` and return to the free lists 64 cycles later, after every lookup that could still read them has left the pipeline.

Publishing writes of successive commands are at least 48 cycles apart. A lookup presents its last table request 38 cycles after acceptance and has made its last table read by cycle 39, so it overlaps at most one publishing write and sees the tables either before or after it. Without this fence, a lookup could read a node before one command and a result word after a later replace, and return a next hop that no table state held.

The engine is split by function into the modules below. The sequencer and the block keeper meet on ``fhd_rupd_block_if``, and the walk and the skip row work reach the banks through ``fhd_rupd_access_if`` and the sequencer's access routing.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``fhd_rupd_seq``
     - Command capture, the state machine and plan of each command, the fresh path rows (``fhd_rupd_fresh``), array copies (``fhd_rupd_copy``), the publishing write, and the routing of every access to its bank (``fhd_rupd_bus``)
   * - ``fhd_rupd_walk``
     - The walk from the root table, with the node, prefix, skip rows and deepest surviving ancestor it finds
   * - ``fhd_rupd_skip``
     - Skip row splits and merges
   * - ``fhd_rupd_blocks``
     - Checks, takes and deferrals of blocks, and the reserve class drawn in each pool
   * - ``fhd_rupd_ports``
     - A request register per bank update port, shared with the allocator's tag and link words

A /48 insert sets a bit of its level-7 node's /48 bitmap and copies the node's result array with the new result in place. A lone /48 gets a fresh level-7 node, and the path above it, like any other insert below the deepest existing node. Level-8 internal bit 0 is never used. A level-7 node is removed upward only when all three of its bitmaps are empty.

Skip rows and canonical form
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine keeps the trie in canonical form after every command. A regular node other than a level-0 root holds at least one internal prefix, /48 bit or /66 bit, or at least two children. Every maximal chain of nodes that hold no prefix and one child is stored as exactly one skip row at the chain's first level, which points at the one regular node below the chain, kept in a one-row block. The rows per level therefore depend only on the route set, whatever order the routes arrived in, and you can predict the free words of every node pool from the routes alone.

The walk passes a skip row as a lookup does. It compares the key's bits for the levels of the chain with the stored bits and goes on at the target on a match. It stops at the skip row when the key leaves the chain at some level j, or when the prefix of the command ends at a level j inside the chain. A delete or replace that stops there completes with NOT_FOUND, because a chain holds no prefix. An insert splits the skip row.

The walk never follows a skip row that fails ``skip_levels_ok`` for its level, including any typed row at level 0 or 10, so no bank index it forms goes past level 10. The command then completes with BAD_ROW before it checks or takes a block. ``fhd_rupd_skip`` applies the same check to the row it reads for a split (the chain's target) or a merge (the emptied node's child), and a failing row ends the command with BAD_ROW before anything is taken or written. A child array that is copied is copied word for word, so a corrupted row elsewhere in that array moves with it.

.. list-table::
   :header-rows: 1

   * - Command
     - Work in fresh blocks
     - Publishing write
   * - Insert below the deepest node D
     - Copy D's child array with the new row in place. The new row is the node with the prefix, or a skip row to a one-row block that holds it.
     - D, with its new external bitmap and child base
   * - Insert into an empty VRF
     - A root, then a skip row from level 1 when the prefix lies deeper than level 1, then the node with the prefix
     - The root table entry
   * - Insert whose key leaves a skip row at level j
     - A node at level j with two children in a fresh two-row array: the rest of the old chain (a skip row, or the target itself when j is the chain's last level) and the new branch (the node with the prefix, or a skip row to it)
     - The skip row's own word, shortened to end above j, or the new node when j is the skip row's own level
   * - Insert whose prefix ends at level j inside a chain
     - A node at level j with the prefix and one child: a skip row for the rest of the chain, or the target's own block when j is the chain's last level
     - As above
   * - Delete that leaves a node E other than a root with no prefix and one child
     - A one-row copy of E's child only when that child is a regular node in a two-row array. A surviving skip row below E is absorbed into the merged row.
     - The top word of the merged chain: the skip row above E, or E itself when no skip row is above
   * - Any other delete
     - Copy the result array without the entry, or when the node empties, the child array of the deepest surviving ancestor without the emptied branch
     - The node, the surviving ancestor, or the root table entry when the VRF empties

A split needs at most one block at level j, one at level j + 1, one at the prefix level and one result word, and a merge at most one one-row block. When a node merges, its child array is not shrunk first, because the merged skip row would leave that copy unlinked and the pool would lose it. A delete that empties a node removes every skip row on the way up with its target, and the blocks of the whole removed branch, the emptied node's own block and the child array it no longer uses all go to the deferred-free queue.

Allocation
~~~~~~~~~~

``fhd_alloc`` keeps one pool per node memory and one for the result memory, and each pool is a small allocator of its own (``fhd_alloc_node`` for levels 1 to 10, ``fhd_alloc_list`` for level 0 and the result memory) with its own deferred-free queue and its own path to its memory's update port. Pools work in parallel. Requests are rounded up to size classes: classes 1 to 8 are exact and larger classes are at most 25 percent apart, so a block is freed from its array length alone. Each pool has a bump pointer over memory never used, and its reserve sits above the bump region at the top of the pool.

Node pools
^^^^^^^^^^

The free blocks of levels 1 to 10 merge. The first and the last word of every free block carry a tag: a skip row with a level count of zero, which no lookup or update walk follows, holding the block's size, and in the first word the links to both neighbours on its free list. Free list k holds the blocks of CLASS_SIZE[k] to CLASS_SIZE[k + 1] - 1 words, and the top list (class 66) every larger block, so every block on list k or above can serve a request of class k. The lists are doubly linked. A list head keeps a stale back link, which is never read while the block is the head, so popping a head costs one read.

A take uses the request's own list, else the bump region, else the smallest non-empty list above, found by a priority encoder over the lists' non-empty flags. A delete may then draw on the reserve. A block larger than the request is split: the request gets the head, and the tail stays one free block, tagged and pushed on the list of its size. The pool clears the tag from the first and the last word of every block it hands out (from the bump region, a list or a split) before it answers, so the route engine never writes into a block whose edge still carries a tag.

A release reads the word below the block. A tag there ends a free block, whose size gives its first word, and that block is unlinked. The release then reads the word above the block, which is the first word of the next block, and unlinks it if it is free. A block that ends at the pool's last row has no block above it and makes no read there, because the rows past the pool hold power-up contents. The lowest reserve block, once a delete has drawn it, makes no read below it while the bump pointer is short of the reserve, because the word below then lies in the bump region, which is either never written or holds a stale tag left by a lowering of the bump pointer. Unlinking reads and rewrites the head words of the two list neighbours, because the memories have no write mask. The merged block is tagged and pushed on the list of its size. A block that ends at the bump pointer lowers the bump pointer instead, together with a free block below it, and a block at the pool's first word has no lower neighbour. A release makes at most 15 accesses and a take at most 7, each in one of the pool's update cycles.

No free block ever touches another free block or ends at the bump pointer, and no row written for a lookup carries a tag. The unused words of a block shorter than its class can still hold old tags, but only the first and last words of a block are ever read as a neighbour, and those are cleared when the block is handed out.

Level-0 and result pools
^^^^^^^^^^^^^^^^^^^^^^^^

Level 0 holds one-word roots, and a result word is a 20-bit next hop in which every value is legal, so neither can carry a tag. These pools keep one singly linked list per class, with the link in the free block's first word. A take uses the request's own list, else waits for a queued release of its class, else the bump region, else the smallest larger list, and a split returns the tail to the lists in class-sized pieces, largest first. Their blocks never merge.

Reserve
^^^^^^^

Every pool except level 0 keeps one reserve block per size class for route deletes, carved from the top of the pool at reset in ascending class order, class 1 lowest. A node pool clears the tag from the first and last word of every reserve block once the reset sweep releases the node memories' update cycles, and no command starts before it has done so. Reserve blocks never merge, because their edge words carry no tag. A delete takes an ordinary free block first and the reserve only when none fits. When it draws reserve class k in a pool, the block it unlinks in that pool is marked. On its release the first class-k words of that block refill the reserve (a node pool clears their edge words first), and the rest is released. A node pool releases it as one block, which merges with a free block above it or lowers the bump pointer as any release does, and the result pool returns it in class-sized pieces, largest first, as after a split.

A delete takes at most one block, and always in a pool where the same delete unlinks a block of the same class or a larger one, so its own release gives back every reserve class it draws. The deletes that take a block are these:

.. list-table::
   :header-rows: 1

   * - Delete
     - Block taken
     - Block unlinked in the same pool
   * - A prefix of a node that keeps other results, n results before
     - Result pool, n - 1 words
     - The node's result array, n words
   * - The last entry of a node, whose deepest surviving ancestor at level L had c children (c of at least 2) and is a root, keeps a prefix or keeps two or more children
     - Level L + 1, c - 1 words
     - The ancestor's child array, c words
   * - The last entry of a node, whose surviving ancestor at level L (not a root) is left with no prefix and one regular child, which is copied for the merged skip row
     - Level L + 1, one word
     - The ancestor's two-row child array

Every other delete takes no block: a node that keeps its children loses its last result, an ancestor loses its only child, a node left with one child and no prefix merges around a child that already sits in a one-row block, a surviving skip row is absorbed, or the VRF empties. The route engine records for each pool whether its take came from the reserve and which class it drew, and marks the block it unlinks in that pool with that class, whichever array the command copies. The route engine's checker asserts, for every delete that completes, that each pool whose reserve it drew also unlinked a block of at least the class drawn.

Atomic pool operations and the room gate
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each pool runs one operation at a time (a take, a check or a release) with all its reads and writes, so a take can never pop a free block that a release has read and is about to absorb. An insert first checks every pool it needs. A pool that grants the check is held for the insert, and starts no release until the insert's take in that pool, or until the insert is refused, so an insert's check and take in a pool form one operation. A check that cannot be granted while the pool has releases queued waits for them and asks again, and the insert completes with NO_SPACE only when nothing is queued. A refused insert has taken and split nothing. A split whose prefix ends at the last level of a chain needs no block at the target's level, because the new node points at the target's own block.

The route engine's own accesses take priority over the allocator's at every update port. A command starts only when no pool has more than two releases due and not done, and its publishing write waits until every pool's deferred-free queue (four entries) has room, because a command unlinks at most one block per pool.

Pool structure
^^^^^^^^^^^^^^

``fhd_alloc`` steers each request to its pool over one ``fhd_alloc_pool_if`` per pool and returns the addressed pool's answer to the route engine. A node pool is built from three modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``fhd_alloc_node``
     - the sequencer of takes, checks and releases, the bump pointer, the free-word count and the deferred-free queue (``fhd_alloc_defer``)
   * - ``fhd_alloc_node_lists``
     - the non-empty flags of the lists and of the reserve, the priority encoder over the lists above the request's class, and the register file of list heads and reserve blocks
   * - ``fhd_alloc_node_word``
     - the tag word decode and encode, the address of every tag and link access, and the two adders that the sequencer shares between block ends and sizes

Each pool keeps its list heads and reserve addresses in a register file (``fhd_alloc_regfile``) with one row per class, the list head in the low half and the reserve block in the high half. Synthesis maps it to one ASAP7 ``fakeregfile_32x46`` macro per pool, and simulation, the proofs (``FHD_FLOP_REGFILES``) and arrays of at most 64 bits use flip-flops with the same timing. Only the non-empty flags are flops, because a take tests all of them in one cycle. The other state is read one row at a time. The register file returns a row in the cycle after its address, so the sequencer presents the list it will hold in the next cycle (``list_next``). A take therefore chooses its list in the request cycle and reads the head in the next one, the cycle in which it requests the head word from the memory, so no request input reaches the memory port in the same cycle. A reserve draw reads its class's row in the same way and answers with the row in the following cycle. A node pool writes the carved reserve addresses into the register file while it clears the edge words of the reserve blocks after reset, and the root and result pools, which have no such sweep, keep a flag per class that selects the carved address until the class's first refill.

The grant address is valid only with a granted take.

Cuckoo tables
-------------

Each ACL tuple is a two-way cuckoo table in its own pair of memories, 320 rows of two slots each. An IPv6 tuple uses an even tuple and the following odd one together, with the same row in both memories of a way, so that it keeps two slots per bucket. The host table is a two-way cuckoo table of 10,240 rows of two slots per way. Every row index comes from an H3 hash, a fixed random XOR matrix generated by ``scripts/gen_h3.py`` into ``rtl/fhd_h3_pkg.sv``.

``fhd_aupd`` is the only writer of these memories, so it can update a slot by reading and rewriting its row. An insert whose two buckets are full searches breadth-first from both for a bucket with a free slot, reading at most 128 buckets and following paths of at most 32 moves. A flop per ACL bucket marks whether it has a free slot, so the search recognizes a free bucket when it lists it and reaches one level deeper for the same reads. The moves then run from the free bucket backwards, each entry written into its new slot before its old slot is overwritten, so a rule is always present in at least one of its buckets. The new entry is written last, and that write publishes the insert.

A rule for which no path is found goes to the 64-entry stash. Each stash entry keeps its tuple, both bucket indices and its own copy of the tuple's mask, written with the entry. The copy stays exact because a mask can change only while its tuple holds no rules, and it saves a 312-bit eight-way multiplexer per entry. An entry matches when the key agrees with its stored key on every bit of its mask, its tuple is active for the key's family, and its range checkers hit. Stash writes are made in the ACL memories' update cycle and the stash is compared one cycle after the ACL request, so a lookup sees the stash and the memories after the same writes and never misses a rule that moves between them. When a delete frees a slot, one stash entry that can use it is written into the table before it is cleared from the stash.

Reset
-----

Reset is synchronous. After reset ``fhd_ctl`` sweeps every row of the root table, the host table and the ACL memories to zero, one row per cycle, while ``key_ready`` and ``s_cmd_tready`` stay low. The node and result memories are never swept, because a word is only read once it has been written and linked.

Reduced-size build
------------------

The define ``FHD_REDUCED`` selects small tables: 512 rows per node memory, 2,048 result words, 320 rows per host way, two ACL tuples of 160 rows, an 8-entry stash and 8 range checkers. Every unit keeps its logic, and the command formats are unchanged.

The reset sweep takes 2,048 cycles, and SWEEP_ROW ends at 2,048. A 16-bit hash h selects ACL row (h x 5) >> 11 and host row (h x 5) >> 10. Every node pool, level 0 included, is 512 words and the result pool is 2,048 words, with the same reserves as at full size (352 words in each of pools 1 to 10 and 663 in pool 11). Tuples 2 to 7 and range checkers 8 to 63 do not exist, and no command may name them.

The build is used for ``make pnr``, the gate-level checks, the formal proofs and the second top-level testbench (``make tb-reduced``).
