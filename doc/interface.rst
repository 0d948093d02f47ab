Figurehead-FIB interface specification
======================================

Figurehead-FIB (``fhd_top``) looks up one route and one ACL rule for every packet key you offer it. It runs on one clock (``clk``, 360 MHz) with one synchronous active-low reset (``rst_n``). Keys enter on a valid/ready port and each result leaves exactly 44 cycles later, in order, on a port with no backpressure. Tables are changed while lookups run by commands on a 64-bit AXI4-Stream slave, and every command is answered on a 64-bit AXI4-Stream master. Control and status registers sit on an AXI4-Lite slave.

The block holds these tables:

.. list-table::
   :header-rows: 1

   * - Table
     - Capacity
   * - IPv4 longest-prefix routes, /0 to /32
     - 262,144 across 1,024 VRFs
   * - IPv6 longest-prefix routes, /0 to /66
     - 65,536 across 1,024 VRFs
   * - IPv6 /128 host routes
     - 32,768 (80 percent of 40,960 slots)
   * - ACL rules
     - 8,192 IPv4 or 4,096 IPv6 (80 percent of the slots), in up to 8 tuples
   * - ACL stash
     - 64 rules
   * - Port-range checkers
     - 64

Ports
-----

No output depends combinationally on an input other than ``rst_n``. Addresses of the IPv4 family use bits [31:0] of a 128-bit field, and the upper 96 bits are ignored.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, rising edge
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``key_valid``
     - in
     - 1
     - A key is offered
   * - ``key_ready``
     - out
     - 1
     - The key is accepted in a cycle with ``key_valid`` and ``key_ready`` both high
   * - ``key_tag``
     - in
     - 8
     - Returned with the result
   * - ``key_vrf``
     - in
     - 10
     - VRF
   * - ``key_family``
     - in
     - 1
     - 0 for IPv4, 1 for IPv6
   * - ``key_src``, ``key_dst``
     - in
     - 128 each
     - Source and destination address
   * - ``key_proto``
     - in
     - 8
     - IP protocol
   * - ``key_sport``, ``key_dport``
     - in
     - 16 each
     - Source and destination L4 port
   * - ``key_dscp``
     - in
     - 6
     - DSCP
   * - ``res_valid``
     - out
     - 1
     - A result is present (no ready)
   * - ``res_tag``
     - out
     - 8
     - Tag of the key
   * - ``res_route_hit``
     - out
     - 1
     - A route or a host route matched
   * - ``res_host_hit``
     - out
     - 1
     - The next hop comes from a host route
   * - ``res_next_hop``
     - out
     - 20
     - Next-hop index, 0 when ``res_route_hit`` is low
   * - ``res_acl_hit``
     - out
     - 1
     - An ACL rule matched
   * - ``res_acl_action``
     - out
     - 8
     - Action of the winning rule, 0 on a miss
   * - ``res_acl_rule``
     - out
     - 14
     - Rule ID of the winning rule, 0 on a miss
   * - ``s_cmd_tvalid``, ``s_cmd_tready``, ``s_cmd_tdata``, ``s_cmd_tlast``
     - in, out, in, in
     - 1, 1, 64, 1
     - Command stream
   * - ``m_cpl_tvalid``, ``m_cpl_tready``, ``m_cpl_tdata``, ``m_cpl_tlast``
     - out, in, out, out
     - 1, 1, 64, 1
     - Completion stream, ``m_cpl_tlast`` always 1
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - 
     - 12-bit address, 32-bit data
     - AXI4-Lite slave (``awprot`` and ``arprot`` are ignored)
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high

Lookups
-------

Key port
~~~~~~~~

``key_ready`` is low in one cycle of every six, so you can offer at most five keys in six cycles (300 Mpps at 360 MHz). The low cycles keep a fixed phase whether or not keys are offered, and the Reset section gives their cycle numbers. ``key_ready`` is also low while ``rst_n`` is low and during the reset sweep. It never depends on ``key_valid``.

The result of a key accepted in cycle *c* is on the result port in cycle *c* + 44, with ``res_valid`` high for that one cycle. Results leave in acceptance order and are never held back, so your consumer must take every result in the cycle it appears.

Route result
~~~~~~~~~~~~

The route lookup uses ``key_vrf``, ``key_family`` and ``key_dst``. Among the routes of that VRF and family whose prefix covers the destination, the longest one supplies the next hop. For an IPv6 key, a host route with the same VRF and the same 128-bit address overrides the longest-prefix match. A host route never matches an IPv4 key.

.. list-table::
   :header-rows: 1

   * - Case
     - ``res_route_hit``
     - ``res_host_hit``
     - ``res_next_hop``
   * - Host route matches
     - 1
     - 1
     - Host route's next hop
   * - No host route, a prefix covers the address
     - 1
     - 0
     - Longest prefix's next hop
   * - Neither
     - 0
     - 0
     - 0

An IPv6 prefix covers at most the top 66 address bits, so the low 62 bits of an IPv6 destination never change the longest-prefix match.

ACL result
~~~~~~~~~~

A rule lives in a tuple. A tuple has a family and a mask over the ACL key (VRF, source and destination address, protocol, source and destination port, DSCP). A rule matches a key when all of these hold:

- the tuple is configured and its family equals ``key_family`` (an IPv4 rule never matches an IPv6 key, and the reverse)
- the key ANDed with the tuple's mask equals the rule's stored key
- each of the rule's two range references is unused, or names a range checker that hits for this key

A range checker holds a field (source or destination port), a low bound and a high bound, and hits when low <= port <= high. A checker with low greater than high never hits.

Among the matching rules, the one with the highest priority wins, and on equal priority the one with the lower rule ID wins. ``res_acl_hit`` is 1 and ``res_acl_action`` and ``res_acl_rule`` come from the winner. Without a match all three are 0.

Consistency
~~~~~~~~~~~

Every result equals the lookup of one table state: the state before or after one command. Successive results never show an older table state than an earlier result. A lookup accepted in the cycle after a completion has been presented on ``m_cpl_tvalid`` (or later) sees that command and every earlier one. The ordering rules below make this hold.

Commands
--------

A command is one AXI4-Stream packet of 64-bit beats ending with ``s_cmd_tlast``. Beat 0 always carries the opcode in bits [7:0] and a tag in bits [15:8]. The block executes commands one at a time in arrival order and answers each with exactly one completion, in the same order. Bits not listed below are reserved and ignored.

Opcodes
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Beats
   * - 0x00
     - NOP
     - 1
   * - 0x01, 0x02, 0x03
     - ROUTE_INSERT, ROUTE_REPLACE, ROUTE_DELETE
     - 3
   * - 0x04, 0x05, 0x06
     - HOST_INSERT, HOST_REPLACE, HOST_DELETE
     - 3
   * - 0x08
     - ACL_INSERT
     - 7
   * - 0x09
     - ACL_DELETE
     - 6
   * - 0x0A
     - TUPLE_MASK
     - 6
   * - 0x0B
     - RANGE_WRITE
     - 1

Route commands
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - [25:16]
     - VRF
   * - 0
     - [26]
     - Family, 0 for IPv4 and 1 for IPv6
   * - 0
     - [39:32]
     - Prefix length
   * - 0
     - [59:40]
     - Next hop (ignored by ROUTE_DELETE)
   * - 1
     - [63:0]
     - Address bits [127:64]
   * - 2
     - [63:0]
     - Address bits [63:0] (an IPv4 address in [31:0])

A route is identified by its VRF, family, prefix length and the address bits inside the prefix. Address bits below the prefix length are ignored.

- ROUTE_INSERT adds the route. It completes with EXISTS, and changes nothing, if the route is present. It completes with NO_SPACE, and changes nothing, if a block of the size class it needs cannot be had in some pool: none is free in that class, none is left in the pool's never-used region, no larger free block can be split, and none is waiting to be released. In pools 1 to 10 free blocks merge with their free neighbours, but in every pool NO_SPACE can still come while POOL_FREE is larger than the block needed, when the free words lie in blocks that are each too small.
- ROUTE_REPLACE changes the next hop of a present route, and completes with NOT_FOUND if it is absent.
- ROUTE_DELETE removes a present route, and completes with NOT_FOUND if it is absent. A delete never fails for lack of space.

Any route command completes with BAD_ROW, and changes nothing, when its walk meets a node row that no command writes (see Rows outside the format). BAD_ROW takes precedence over EXISTS, NOT_FOUND and NO_SPACE.

Host route commands
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - [25:16]
     - VRF
   * - 0
     - [59:40]
     - Next hop (ignored by HOST_DELETE)
   * - 1
     - [63:0]
     - IPv6 address bits [127:64]
   * - 2
     - [63:0]
     - IPv6 address bits [63:0]

A host route is identified by its VRF and its 128-bit address. HOST_INSERT completes with EXISTS if it is present and with TABLE_FULL if the host table finds no place for it. HOST_REPLACE and HOST_DELETE complete with NOT_FOUND if it is absent.

ACL rule commands
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - [18:16]
     - Tuple
   * - 0
     - [28:19]
     - VRF
   * - 0
     - [36:29]
     - Protocol
   * - 0
     - [42:37]
     - DSCP
   * - 0
     - [49:43]
     - Range reference 0: [49] used, [48:43] checker index
   * - 0
     - [56:50]
     - Range reference 1: [56] used, [55:50] checker index
   * - 0
     - [57]
     - Family, 0 for IPv4 and 1 for IPv6
   * - 1
     - [15:0], [31:16]
     - Source port, destination port
   * - 2, 3
     - [63:0]
     - Source address bits [127:64], [63:0]
   * - 4, 5
     - [63:0]
     - Destination address bits [127:64], [63:0]
   * - 6 (insert only)
     - [13:0]
     - Rule ID
   * - 6 (insert only)
     - [31:16]
     - Priority, higher wins
   * - 6 (insert only)
     - [39:32]
     - Action

The block ANDs the rule's key with the tuple's mask before it stores or compares it. A rule is identified by its tuple, its masked key and both range references. A range reference whose used bit is 0 is stored with index 0, so its index is not part of the identity. The rule ID, priority and action are not part of the identity either. Rules that differ only in their range references are different rules.

- ACL_INSERT completes with BAD_TUPLE if the tuple is not configured, if the command's family differs from the tuple's family, or if the tuple is the partner claimed by an IPv6 tuple. It completes with EXISTS if a rule of the same identity is present, in a bucket or in the stash. A rule that finds no bucket slot goes to the stash (info bit 16 is set), and with the stash full the insert completes with TABLE_FULL.
- ACL_DELETE completes with BAD_TUPLE under the same conditions and with NOT_FOUND if no rule of that identity is present. When the delete frees a bucket slot and a stash rule of the same tuple has that bucket as one of its two candidate buckets, one such rule moves from the stash into the slot before the completion is sent, so STASH_USED read after the completion is exact. No cuckoo moves are made for a refill.

Rule IDs are not checked for uniqueness. If two matching rules have the same priority and rule ID, either one's action may be returned.

Tuple-mask and range-checker commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Command
     - Beat
     - Bits
     - Field
   * - TUPLE_MASK
     - 0
     - [18:16]
     - Tuple
   * - TUPLE_MASK
     - 0
     - [19]
     - 1 to configure the tuple, 0 to remove it
   * - TUPLE_MASK
     - 0
     - [20]
     - Family, 0 for IPv4 and 1 for IPv6
   * - TUPLE_MASK
     - 0
     - [30:21], [38:31], [44:39]
     - VRF, protocol and DSCP masks
   * - TUPLE_MASK
     - 1
     - [15:0], [31:16]
     - Source and destination port masks
   * - TUPLE_MASK
     - 2, 3
     - [63:0]
     - Source address mask bits [127:64], [63:0]
   * - TUPLE_MASK
     - 4, 5
     - [63:0]
     - Destination address mask bits [127:64], [63:0]
   * - RANGE_WRITE
     - 0
     - [21:16]
     - Checker index
   * - RANGE_WRITE
     - 0
     - [24]
     - Field, 0 for source port and 1 for destination port
   * - RANGE_WRITE
     - 0
     - [47:32], [63:48]
     - Low bound, high bound

A mask bit of 1 means the key bit is compared. For an IPv4 tuple the upper 96 bits of both address masks are ignored. A TUPLE_MASK with bit 19 at 0 removes the tuple, and its family bit and masks are then ignored. Removing an IPv6 tuple 2k releases its partner 2k + 1 at once.

An IPv6 tuple takes two tuples' memories. An IPv6 mask is only allowed on an even tuple 2k, and it claims tuple 2k + 1 as its partner for as long as tuple 2k stays IPv6. The outcomes of TUPLE_MASK are these, checked in this order:

.. list-table::
   :header-rows: 1

   * - Condition
     - Status
   * - IPv6 mask on an odd tuple
     - BAD_TUPLE
   * - The tuple is the claimed partner of an IPv6 tuple
     - BAD_TUPLE
   * - The tuple holds a rule
     - TUPLE_BUSY
   * - IPv6 mask on tuple 2k while tuple 2k + 1 is configured by a TUPLE_MASK of its own or holds a rule
     - TUPLE_BUSY
   * - Otherwise
     - OK

An accepted TUPLE_MASK completes only after every lookup that could have used the old mask has left the ACL part of the pipeline. A RANGE_WRITE always completes with OK and applies to every lookup accepted after its completion.

Completions
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [7:0]
     - Opcode of the command
   * - [15:8]
     - Tag of the command
   * - [19:16]
     - Status
   * - [31:20]
     - Zero
   * - [47:32]
     - Execution cycles, from dispatch to the end of the command, saturating at 65,535 (0 for NOP and for commands that complete BAD_OPCODE or BAD_LENGTH)
   * - [48]
     - The ACL rule was placed in the stash
   * - [54:49]
     - Number of cuckoo moves the insert made, 0 for any status other than OK
   * - [63:55]
     - Zero

.. list-table::
   :header-rows: 1

   * - Status
     - Name
     - Meaning
   * - 0
     - OK
     - Done
   * - 1
     - EXISTS
     - The route, host route or rule is already present
   * - 2
     - NOT_FOUND
     - The route, host route or rule is absent
   * - 3
     - NO_SPACE
     - A route insert found no room in the node or result memory
   * - 4
     - TABLE_FULL
     - A host route or ACL rule insert found no place
   * - 5
     - BAD_OPCODE
     - The opcode is not in the table above
   * - 6
     - BAD_LENGTH
     - The packet has the wrong number of beats for its opcode, or a route prefix is longer than /32 (IPv4) or /66 (IPv6)
   * - 7
     - BAD_TUPLE
     - See the ACL and tuple-mask rules
   * - 8
     - TUPLE_BUSY
     - See the tuple-mask rules
   * - 9
     - BAD_ROW
     - A route command met a node row that no command writes, so the trie memory has been corrupted

A command is dispatched only when its completion has room in the completion queue. BAD_OPCODE takes precedence over BAD_LENGTH. A packet of any length with an unknown opcode is consumed to its last beat. A refused packet is completed after its last beat. A command that completes with any status other than OK changes no table.

Ordering rules
~~~~~~~~~~~~~~

Each command changes what lookups return with exactly one write, its publishing write. Two publishing writes are always at least 48 cycles apart, and every lookup has made its last table read 39 cycles after acceptance, so a lookup overlaps at most one publishing write. The completion of a command is presented after its publishing write.

Internal moves (copies into fresh memory, cuckoo moves, stash refills, the clearing of an old position, freeing of memory) never change a lookup result.

Where requests meet on one resource, the outcome is as follows.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - A lookup and a command on the same route, host route or rule
     - The lookup returns the state before or after the command. After the completion, the new state.
   * - Two commands
     - Executed in arrival order, each completed before the next starts to change a table
   * - A command whose completion cannot be queued
     - The command waits, ``s_cmd_tready`` falls once the packet buffers are full, and nothing is dropped
   * - An AXI4-Lite read and write presented in the same cycle
     - The write is served first
   * - A counter read in the cycle it changes
     - The read returns the value before or after the change. A read returns the register as it stands in the cycle after its address handshake. LOOKUP counts a key from the cycle after its acceptance, and CMD_COUNT, CMD_ERRORS, UPDATE_MAX and the occupancy registers (ROUTES_V4, ROUTES_V6, HOST_ROUTES, ACL_RULES) count a completion from the cycle after it is queued, at the latest the cycle in which it is first presented.
   * - CTRL counter clear in the cycle a counter would count
     - The counter reads 0 afterwards, and that count is lost
   * - IRQ_STATUS write-1-to-clear in the cycle the same cause is raised
     - The bit stays set

Reset
-----

While ``rst_n`` is low, ``key_ready``, ``s_cmd_tready``, ``m_cpl_tvalid``, ``res_valid``, ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid``, ``s_axil_rvalid`` and ``irq`` are low and no port accepts a transfer. A reset drops every lookup in flight and the command in flight without a result or completion, empties the command and completion buffers, clears every register and counter, removes every route, host route, rule, tuple mask and range checker (checkers return to field 0, low 0, high 0), and frees all node and result memory.

When ``rst_n`` rises, a sweep writes every row of the VRF root table, the host table and the ACL memories to invalid, one row per cycle. The memories start with unknown contents, and only the sweep makes them valid. During the sweep ``key_ready`` and ``s_cmd_tready`` stay low. AXI4-Lite is served from the first cycle after reset, and SWEEP_ROW shows the progress. Counting the first cycle with ``rst_n`` high as cycle 1, the sweep takes cycles 1 to 10,240, keys and commands are accepted from cycle 10,241, and ``key_ready`` is low in every cycle whose number is a multiple of six.

Registers
---------

All registers are 32 bits wide at the byte addresses below, and address bits [1:0] are ignored. Bits that a register does not define read 0. Reads of unmapped addresses return 0, and writes to them or to read-only registers are ignored. Every response is OKAY. ``wstrb`` selects the bytes written in SCRATCH and IRQ_ENABLE. Writes to CTRL and IRQ_STATUS take the whole data word whatever the strobes. The block serves one access at a time and raises each ready in the cycle after it sees the request, so an access takes at least four cycles. A write is seen once both ``awvalid`` and ``wvalid`` are high.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x46484442
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
   * - 0x008
     - SCRATCH
     - RW
     - Free for software
   * - 0x00C
     - CTRL
     - WO
     - Bit 0: write 1 to clear LOOKUP, CMD_COUNT, CMD_ERRORS, UPDATE_MAX and to set STASH_HIGH to STASH_USED. Reads 0.
   * - 0x010
     - STATUS
     - RO
     - Bit 0 sweep running, bit 1 a command is being received, buffered or executed, bit 2 lookups enabled. A completion waiting to be sent does not set bit 1.
   * - 0x014
     - SWEEP_ROW
     - RO
     - Rows swept, 10,240 when the sweep is over
   * - 0x018
     - IRQ_STATUS
     - RW1C
     - Bit 0 a completion with status other than OK, bit 1 the sweep ended, bit 2 an ACL rule was placed in the stash
   * - 0x01C
     - IRQ_ENABLE
     - RW
     - Bits [2:0] enable the causes of IRQ_STATUS. ``irq`` is high when any enabled cause is set.
   * - 0x020
     - LOOKUP_LO
     - RO
     - Accepted keys, bits [31:0]. A read captures bits [63:32] for LOOKUP_HI.
   * - 0x024
     - LOOKUP_HI
     - RO
     - Bits [63:32] captured by the last LOOKUP_LO read
   * - 0x028
     - CMD_COUNT
     - RO
     - Completions queued
   * - 0x02C
     - CMD_ERRORS
     - RO
     - Completions queued with status other than OK
   * - 0x030
     - ROUTES_V4
     - RO
     - IPv4 routes present
   * - 0x034
     - ROUTES_V6
     - RO
     - IPv6 routes present
   * - 0x038
     - HOST_ROUTES
     - RO
     - Host routes present
   * - 0x03C
     - ACL_RULES
     - RO
     - ACL rules present, in buckets and stash
   * - 0x040
     - STASH_USED
     - RO
     - Stash entries in use
   * - 0x044
     - STASH_HIGH
     - RO
     - Highest STASH_USED seen
   * - 0x048
     - UPDATE_MAX
     - RO
     - Longest execution time of any command, in cycles
   * - 0x100 + 4p
     - POOL_FREE[p]
     - RO
     - Free words in pool p, p = 0 to 11 (see below)

The occupancy registers count completions: an insert with status OK adds one and a delete with status OK removes one.

Pools
~~~~~

Node and result memory is handed out in blocks by size class. POOL_FREE[p] reports the words of pool p that are neither in use, nor waiting in the deferred-free queue, nor held in reserve. A block unlinked by a command is released 64 cycles after that command's publishing write, and POOL_FREE counts its words from that cycle on (less a reserve refill, below), even while the pool is still merging it with its neighbours. After reset every POOL_FREE register reads its pool's size less its reserve.

Pools 1 to 11 keep one block of every size class in reserve for route deletes, so that a delete never fails for lack of space. A delete takes an ordinary free block first and the reserve only when none fits. When a delete takes the reserve block of class k, the block it unlinks in the same pool is marked, and on its release the first class-k words refill the reserve and the rest return to the free words, in pool 11 in class-sized pieces, largest first, as after a split. An insert first checks that every pool it needs can supply its block, and an insert that completes NO_SPACE has taken and split nothing, so every POOL_FREE reads as it did before the insert.

A request of class k is served from the first of these that has a block: the free list of class k, the pool's never-used region above its bump pointer, and the smallest non-empty list above k. Free lists are last in, first out. In pools 1 to 10, list k holds free blocks of CLASS_SIZE[k] words up to one word short of the next class, and the top list every larger block, so any block on list k or above can serve class k. When a larger free block is split, the request gets its first words. Pools 1 to 10 keep the rest as one free block, and pools 0 and 11 return it in class-sized pieces, largest first. In pools 1 to 10 a released block merges with a free block directly below or above it, and a block that ends at the bump pointer lowers the bump pointer, together with a free block below it. Reserve blocks never merge. Once every release due has finished, the status of an insert (OK or NO_SPACE) therefore follows from the earlier commands. The address of a block is not visible at the ports, and a testbench can also rely on POOL_FREE, on NO_SPACE being an insert status only, and on a refused insert changing no POOL_FREE.

.. list-table::
   :header-rows: 1

   * - Pool
     - Memory
     - Words
     - Reserve
     - POOL_FREE after reset
   * - 0
     - Trie level 0 (roots)
     - 2,048
     - 0
     - 2,048
   * - 1 to 10
     - Trie levels 1 to 10
     - 6,100, 11,300, 27,200, 30,600, 15,400, 13,000, 9,900, 1,900, 3,500, 2,550
     - 352 each (classes 1 to 66)
     - 5,748, 10,948, 26,848, 30,248, 15,048, 12,648, 9,548, 1,548, 3,148, 2,198
   * - 11
     - Result memory
     - 350,000
     - 663 (every class)
     - 349,337

The size classes are 1 to 9, 11, 13, 16, 19, 23, 28, 35, 43, 53, 66, 82, 102 and 127 words. An array of n entries takes the smallest class of at least n words.

Cuckoo insert order
-------------------

HOST_INSERT and ACL_INSERT place a new entry as described here. You need the order to predict where an entry lands and how many moves an insert makes. The search is bounded, so an insert can fail while a longer path of moves exists.

Placement without moves
~~~~~~~~~~~~~~~~~~~~~~~

An insert first reads its two candidate buckets, row h0 of way 0 and row h1 of way 1. If either bucket has a free slot, the new entry is written there and nothing moves. The entry goes to way 1 when the way 0 bucket is full, or when the way 1 bucket is empty and the way 0 bucket holds one entry. In every other case it goes to way 0. Within the chosen bucket it takes slot 0 if that slot is free, and slot 1 otherwise. An IPv6 rule slot counts as used when either of its halves is valid.

Path search
~~~~~~~~~~~

When both candidate buckets are full, the block searches for a path of moves. The search keeps one list of buckets per way. The way 0 list starts with h0 and the way 1 list with h1, both at depth 0. A bucket is read only if it is on a list, and it is read at most once.

The search runs in rounds, one per update cycle of the table (every six clock cycles). Round 0 is the read of the two candidate buckets. In every later round r, each way reads the first unread bucket on its list if that bucket was listed in round r - 2 or earlier, and otherwise reads nothing in that round. The children that round 0 takes from slot 1 count as listed in round 1. Round 1 therefore never reads.

Every entry of a bucket read in round r is a child. The child's bucket is its other candidate bucket, in the other way, computed from its key, and the child's depth is one more than the depth of the bucket it was read from. The children of round r are taken in this order: way 0 slot 0, way 1 slot 0, way 0 slot 1, way 1 slot 1. Each child is handled as follows, and the first rule that applies decides:

#. If the child's depth is over 32, it is dropped.
#. If the child's bucket is already on the list of its way, it is dropped.
#. For an ACL rule, if the child's bucket has a free slot, the search ends and that bucket is the leaf. The block keeps a free flag for every ACL bucket, so it knows this without reading the bucket.
#. If the list of the child's way holds fewer than 64 buckets, the child's bucket is appended to it, as listed in round r.
#. Otherwise the child is dropped.

The host table keeps no free flags, so a host bucket is seen to be free only when it is read. For a host route, the search ends in the first round in which a bucket read by the search has a free slot, and that bucket is the leaf. If both ways read such a bucket in that round, the way 0 bucket is the leaf. The children of that round are not listed.

The search fails when every listed bucket has been read and no leaf was found. Because each list holds at most 64 buckets, the search reads at most 128 buckets, the two candidate buckets included. A read that was requested before the search ended is still made, and it is counted in these 128.

Moves
~~~~~

The path runs from the leaf back to a candidate bucket, each step going to the bucket that the child was read from. The number of moves equals the depth of the leaf, at most 32, and it is reported in completion bits [54:49]. The moves are made from the leaf backwards:

#. The entry that produced the leaf moves into the first free slot of the leaf, slot 0 if it is free.
#. Every earlier entry on the path moves into the slot that the entry after it left.
#. The new entry is written last, into the slot left free in its candidate bucket. This write is the publishing write.

Every entry is written to its new slot before its old slot is overwritten, so a lookup always finds it in at least one of its buckets.

If the search fails, an ACL rule is placed in the stash (completion bit 48) when the stash has a free entry, and the insert otherwise completes with TABLE_FULL. A host route insert whose search fails completes with TABLE_FULL. In both cases no table row is written.

Table formats
-------------

You need the formats below only to build colliding test keys or to read memory dumps. Bit fields are listed from the most significant end.

Trie
~~~~

The trie key is 66 bits. An IPv6 address supplies its bits [127:62]. An IPv4 address is placed at offset 5: the key is five zero bits, the 32 address bits and 29 zero bits, and an IPv4 /p is stored with trie length p + 5. The trie has 11 levels with a stride of six bits. The node at level L holds the prefixes of trie length 6L to 6L + 5 whose first 6L bits lead to it. The six key bits of level L, bits [65 - 6L : 60 - 6L], are its child index.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - Internal bitmap
     - 63
     - Bit 2^l - 1 + v marks the prefix of relative length l (0 to 5) whose next l bits have value v
   * - External bitmap
     - 64
     - Bit c marks child c. At level 10 it marks the /66 prefixes instead.
   * - /48 bitmap (level 7 only)
     - 64
     - Bit c marks the /48 prefix whose six bits below the node are c
   * - Child base
     - 16
     - First child, in the next level's memory. Children are contiguous in bit order.
   * - Result base
     - 19
     - First result word. Results are contiguous in internal-bit order, followed at level 7 by the /48 results and at level 10 by the /66 results, each in bit order.

A node row is 163 bits, {type, internal bitmap, external bitmap, child base, result base}, except at level 7, where the /48 bitmap sits above those fields in a 227-bit row. The type bit is 0 in a regular node. A /48 prefix is always held in the /48 bitmap of its level-7 node and never as the relative-length-0 prefix of a level-8 node. At level 7 a matching /48 outranks the internal prefixes, and the walk still goes on to level 8 when the child's external bit is set. A level-7 node is removed only when all three of its bitmaps are empty.

A chain of m nodes at levels k to k + m - 1 that hold no prefix, no /48 bit and one child each is stored as one skip row at level k, in the place of its first node. A skip row has the type bit set and overlays the node fields as shown below. Skip rows are written at levels 1 to 9 only, m is at least 1 and k + m is at most 10, and the row that a skip row points to is a regular node. A walk that reads a skip row compares the key's child indices at levels k to k + m - 1 with the stored ones, goes on at the target on a match and ends at level k on a mismatch. A skip row holds no results.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - Type
     - [162]
     - 1
   * - Reserved
     - [161:74]
     - Zero when written, ignored when read
   * - Levels
     - [73:70]
     - m, the number of chain levels
   * - Key
     - [69:16]
     - The child index at level k + g in bits [69 - 6g : 64 - 6g], for g = 0 to m - 1. The bits below the m used groups are zero.
   * - Target
     - [15:0]
     - Address of the regular node at level k + m

A result word is the 20-bit next hop. A VRF root table entry, at index {family, VRF}, is a valid bit and an 11-bit pointer to the level-0 node.

Rows outside the format
~~~~~~~~~~~~~~~~~~~~~~~

No command leaves a skip row at level 0 or 10, or one whose level count m is 0 or runs past level 10 (k + m over 10), where a walk can reach it. Free node blocks carry a skip row of zero levels as their tag, but no walk reaches a free block. The memories have no error protection, so a reachable row of this kind can only come from a corrupted memory word. The block never follows one:

- A lookup that reads it ends at that level, as on a skip row mismatch. The result is the longest match held in the levels above it, which can be a miss, so the routes under that row are out of reach.
- A route command whose walk reads it, or whose skip row merge or split has to read it, completes with BAD_ROW. It writes no memory word and takes no memory, and every POOL_FREE reads as before.

The row stays until the table is rebuilt. When you see BAD_ROW, log the command, reset the block and load the tables again, because other rows of the same memory may be corrupted in ways the block cannot detect.

Host table
~~~~~~~~~~

The host table has two ways of 10,240 rows. A row holds two slots, and a slot is {valid, VRF (10), address (128), next hop (20)}, 159 bits. A host route lives in one slot of row h0 of way 0 or row h1 of way 1, where h0 and h1 are its bucket indices.

ACL memories
~~~~~~~~~~~~

Tuple t has two ways, each a memory of 320 rows of two 183-bit slots. A slot is {valid, payload (182)}. The stored rule of an IPv4 tuple fills one slot with this payload:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
   * - Reserved, zero
     - 10
   * - VRF
     - 10
   * - Source address
     - 32
   * - Destination address
     - 32
   * - Protocol
     - 8
   * - Source port, destination port
     - 16, 16
   * - DSCP
     - 6
   * - Range reference 0, 1 (used, index)
     - 7, 7
   * - Rule ID
     - 14
   * - Priority
     - 16
   * - Action
     - 8

The rule of an IPv6 tuple 2k is 364 bits: VRF 10, source 128, destination 128, protocol 8, ports 16 and 16, DSCP 6, range references 7 and 7, rule ID 14, priority 16, action 8. Its bits [363:182] fill a slot of tuple 2k + 1's way and bits [181:0] the slot with the same index in the same row of tuple 2k's way, both with valid set.

Hashing
~~~~~~~

Each candidate row comes from an H3 hash, a 16-bit value h in which bit j is the XOR of the input bits i for which bit j of row R[i] of a fixed matrix is 1. Four matrices are used:

.. list-table::
   :header-rows: 1

   * - Matrix m
     - Use
     - Input
     - Input bits
   * - 0
     - ACL way 0 of every tuple
     - Masked ACL key
     - 312
   * - 1
     - ACL way 1 of every tuple
     - Masked ACL key
     - 312
   * - 2
     - Host way 0
     - {VRF, address}
     - 138
   * - 3
     - Host way 1
     - {VRF, address}
     - 138

The masked ACL key is the 312-bit vector {VRF (10), source (128), destination (128), protocol (8), source port (16), destination port (16), DSCP (6)} ANDed with the tuple's mask, with DSCP bit 0 as input bit 0. IPv4 addresses are zero-extended. In the host input, address bit 0 is input bit 0.

The rows of matrix m come from a 64-bit xorshift generator. The state starts at 0x9E3779B97F4A7C15 + m. For each input bit i, from 0 upward, the state is updated with ``s ^= s << 13``, ``s ^= s >> 7`` and ``s ^= s << 17`` (all modulo 2^64), and R[i] is the top 16 bits of the new state.

The row index is (h x 5) >> 10 for the ACL memories (0 to 319) and (h x 5) >> 5 for the host table (0 to 10,239). An IPv6 tuple 2k uses the rows of tuple 2k for both tuples of the pair.

Update timing
-------------

Lookups own five cycles of every six at every memory. The update engines get the sixth, so each table memory takes one update access every six cycles. A route insert walks the trie and copies one result or child array, and each copied word costs two update accesses. At full lookup load, route updates must take 400 cycles on average and never more than 2,000, measured from the later of the command's last beat and the previous command's completion.
