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
     - Input register, VRF root table, 64 range comparators, tuple masking, H3 hashing for the 16 ACL memories and both host ways
     - Root table SRAM, tuple masks and range checkers in flops
   * - ``fhd_trie``
     - Eleven walk stages of three cycles each
     - Node memories of levels 0 to 10
   * - ``fhd_acl``
     - Probes of the 16 ACL memories, masked compare, stash compare, priority resolve, alignment delay
     - 16 ACL memories, 64-entry stash
   * - ``fhd_res``
     - Result read, host-table probe and compare, merge and output register
     - Result memory, host table (two ways)
   * - ``fhd_rupd``
     - Route commands, with copy-on-write of child and result arrays and one publishing write per command
     - Working registers only
   * - ``fhd_alloc``
     - Per-pool size-class free lists, bump pointers, block splitting, deferred-free queue
     - List heads, bump pointers, queue
   * - ``fhd_aupd``
     - Host-route and ACL-rule commands, stash placement, tuple-mask and range-checker writes
     - Per-tuple rule counts
   * - ``fhd_ctl``
     - Command buffers and decode, completion queue, AXI4-Lite registers, slot arbiter, reset sweep
     - Counters, control and status registers

Units are connected by SystemVerilog interfaces with modports (``rtl/fhd_*_if.sv``). The top level, ``fhd_top``, has flat ports only.

Lookup pipeline
---------------

The cycle in which a key is accepted is cycle 0. Every memory is read by a lookup at a fixed offset from it.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 1
     - Input register. Root table access. Range compare and tuple masking.
   * - 2
     - Root entry returns. H3 hashes of the masked keys and of the host key.
   * - 3
     - Trie level 0, the 16 ACL memories and both host ways are read. The stash is sampled.
   * - 3 + 3L
     - Trie level L is read (L = 0 to 10)
   * - 4 to 9
     - ACL compare, then priority resolve over four cycles
   * - 36
     - The result memory is read at the best-match pointer
   * - 38, 39
     - Host override and merge with the ACL verdict, output register
   * - 40
     - Result on the port

The trie key is 66 bits. An IPv4 address is placed at bit offset 5, so IPv4 /19 to /24 share one level-4 node and a cluster of /24 routes does not need one node each. Each level reads one node (63-bit internal bitmap, 64-bit external bitmap, child base, result base), finds the longest internal prefix that matches its six key bits, and, if there is one, replaces the best-match pointer with the result base plus the number of internal bits set before it. The next address is the child base plus the number of external bits set below the child index. A walk ends at the first missing child, and later levels do not read their memory. At level 10 the external bitmap marks /66 prefixes, whose results follow the internal ones. The best match travels as a pointer, so the result memory is read once per lookup.

The ACL memories are read in the same cycle as trie level 0. Each slot candidate is compared with the key ANDed with its tuple's mask, the two range references are checked against the range vector computed in cycle 1, and the stash is compared in full. Priority resolve takes four cycles because 96 candidates need seven levels of compare-and-select. The verdict then rides a delay line to the merge.

Slots and bank ports
--------------------

``fhd_ctl`` runs a modulo-6 phase counter and holds ``key_ready`` low in phase 5. A memory read by lookups at offset d therefore never sees a lookup in the cycle whose phase is (5 + d) mod 6, and that cycle is its update cycle. ``fhd_bank`` wraps each memory with this multiplexer. An update engine raises a request on the memory's ``fhd_bank_if`` port and holds it until the update cycle grants it, so every request is served within six cycles. Idle lookup cycles are never given to updates, which keeps the grant pattern independent of traffic.

Route updates
-------------

``fhd_rupd`` walks the trie through the update cycles exactly as a lookup would and then changes one word that lookups can reach: a node, a result word or a root table entry. Every new or changed array is first built in freshly allocated memory that no lookup can reach, and the single publishing write links it in. The blocks that the publishing write unlinks go to the deferred-free queue of ``fhd_alloc`` and return to the free lists 64 cycles later, after every lookup that could still read them has left the pipeline.

Publishing writes of successive commands are at least 48 cycles apart. A lookup reads its memories within 36 cycles, so it overlaps at most one publishing write and sees the tables either before or after it. Without this fence, a lookup could read a node before one command and a result word after a later replace, and return a next hop that no table state held.

``fhd_alloc`` keeps one pool per node memory and one for the result memory. Each pool has a bump pointer over memory never used and a LIFO free list per size class, linked through the first word of each free block. Classes 1 to 8 are exact and larger classes are at most 25 percent apart. An allocation takes the exact class, then the bump region, then the smallest larger class that has a free block, which is split: the request gets the head and the tail returns to the free lists in class-sized pieces. Every live block therefore has exactly the size of its class, and a block is freed from its array length alone.

A route delete copies the node's result array without the entry. When the node empties, the parent's child array is copied without it, and this repeats upward while ancestors empty. The root table entry is cleared when the last route of a VRF and family goes. A delete needs a fresh block one class smaller, so every pool except level 0 keeps one reserve block per size class, carved from the top of the pool at reset. A delete takes an ordinary free block first and the reserve only when none fits. The reserve block is refilled from the delete's own old block when that block is released. Released blocks otherwise return whole to their class, and a request waits for a block of its exact class that is about to be released rather than take fresh words from the bump region. Without that rule, every insert and delete of the same route would take fresh words and leave smaller pieces behind.

An insert whose allocation fails while blocks of its pool wait in the deferred-free queue waits for their release and tries again. It completes with NO_SPACE only when nothing is waiting, after returning every block it took to the free lists.

Cuckoo tables
-------------

Each ACL tuple is a two-way cuckoo table in its own pair of memories, 320 rows of two slots each. An IPv6 tuple uses an even tuple and the following odd one together, with the same row in both memories of a way, so that it keeps two slots per bucket. The host table is a two-way cuckoo table of 10,240 rows of two slots per way. Every row index comes from an H3 hash, a fixed random XOR matrix generated by ``scripts/gen_h3.py`` into ``rtl/fhd_h3_pkg.sv``.

``fhd_aupd`` is the only writer of these memories, so it can update a slot by reading and rewriting its row. An insert whose two buckets are full searches breadth-first from both for a bucket with a free slot, reading at most 128 buckets and following paths of at most 32 moves. A flop per ACL bucket marks whether it has a free slot, so the search recognizes a free bucket when it lists it and reaches one level deeper for the same reads. The moves then run from the free bucket backwards, each entry written into its new slot before its old slot is overwritten, so a rule is always present in at least one of its buckets. The new entry is written last, and that write publishes the insert.

A rule for which no path is found goes to the 64-entry stash, which every lookup compares in full against the contents it held when the ACL memories were read. Stash writes are made only in the ACL update cycle, so a lookup never sees a half-finished move between table and stash. When a delete frees a slot, one stash entry that can use it is written into the table before it is cleared from the stash.

Reset
-----

Reset is synchronous. After reset ``fhd_ctl`` sweeps every row of the root table, the host table and the ACL memories to zero, one row per cycle, while ``key_ready`` and ``s_cmd_tready`` stay low. The node and result memories are never swept, because a word is only read once it has been written and linked.
