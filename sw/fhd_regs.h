/* Figurehead-FIB registers and command formats */

#ifndef FHD_REGS_H
#define FHD_REGS_H

#include <stdint.h>

/* Register byte addresses */
#define FHD_REG_ID            0x000u
#define FHD_REG_VERSION       0x004u
#define FHD_REG_SCRATCH       0x008u
#define FHD_REG_CTRL          0x00Cu
#define FHD_REG_STATUS        0x010u
#define FHD_REG_SWEEP_ROW     0x014u
#define FHD_REG_IRQ_STATUS    0x018u
#define FHD_REG_IRQ_ENABLE    0x01Cu
#define FHD_REG_LOOKUP_LO     0x020u
#define FHD_REG_LOOKUP_HI     0x024u
#define FHD_REG_CMD_COUNT     0x028u
#define FHD_REG_CMD_ERRORS    0x02Cu
#define FHD_REG_ROUTES_V4     0x030u
#define FHD_REG_ROUTES_V6     0x034u
#define FHD_REG_HOST_ROUTES   0x038u
#define FHD_REG_ACL_RULES     0x03Cu
#define FHD_REG_STASH_USED    0x040u
#define FHD_REG_STASH_HIGH    0x044u
#define FHD_REG_UPDATE_MAX    0x048u
#define FHD_REG_POOL_FREE(p)  (0x100u + 4u * (uint32_t)(p))

#define FHD_ID_VALUE          0x46484442u
#define FHD_VERSION_VALUE     0x00010000u
#define FHD_POOLS             12u
#define FHD_POOL_RESULT       11u
#define FHD_SWEEP_ROWS        10240u
#define FHD_LOOKUP_LATENCY    44u

/* CTRL bits */
#define FHD_CTRL_COUNTER_CLEAR   (1u << 0)

/* STATUS bits */
#define FHD_STATUS_SWEEP         (1u << 0)
#define FHD_STATUS_CMD_BUSY      (1u << 1)
#define FHD_STATUS_LOOKUP_ON     (1u << 2)

/* IRQ_STATUS and IRQ_ENABLE bits */
#define FHD_IRQ_CMD_ERROR        (1u << 0)
#define FHD_IRQ_SWEEP_DONE       (1u << 1)
#define FHD_IRQ_STASH_SPILL      (1u << 2)

/* Opcodes, beat 0 bits [7:0] */
#define FHD_OP_NOP               0x00u
#define FHD_OP_ROUTE_INSERT      0x01u
#define FHD_OP_ROUTE_REPLACE     0x02u
#define FHD_OP_ROUTE_DELETE      0x03u
#define FHD_OP_HOST_INSERT       0x04u
#define FHD_OP_HOST_REPLACE      0x05u
#define FHD_OP_HOST_DELETE       0x06u
#define FHD_OP_ACL_INSERT        0x08u
#define FHD_OP_ACL_DELETE        0x09u
#define FHD_OP_TUPLE_MASK        0x0Au
#define FHD_OP_RANGE_WRITE       0x0Bu

/* Packet lengths in 64-bit beats */
#define FHD_BEATS_NOP            1u
#define FHD_BEATS_ROUTE          3u
#define FHD_BEATS_HOST           3u
#define FHD_BEATS_ACL_INSERT     7u
#define FHD_BEATS_ACL_DELETE     6u
#define FHD_BEATS_TUPLE_MASK     6u
#define FHD_BEATS_RANGE_WRITE    1u

/* Completion status, completion bits [19:16] */
#define FHD_ST_OK                0u
#define FHD_ST_EXISTS            1u
#define FHD_ST_NOT_FOUND         2u
#define FHD_ST_NO_SPACE          3u
#define FHD_ST_TABLE_FULL        4u
#define FHD_ST_BAD_OPCODE        5u
#define FHD_ST_BAD_LENGTH        6u
#define FHD_ST_BAD_TUPLE         7u
#define FHD_ST_TUPLE_BUSY        8u
#define FHD_ST_BAD_ROW           9u

/* Field placement helper: value v at bits [lsb + width - 1 : lsb] */
#define FHD_FIELD(v, lsb, width) ((((uint64_t)(v)) & ((1ull << (width)) - 1ull)) << (lsb))
#define FHD_GET(w, lsb, width)   ((uint32_t)(((w) >> (lsb)) & ((1ull << (width)) - 1ull)))

/* Beat 0, every command */
#define FHD_B0_OPCODE(v)         FHD_FIELD(v, 0, 8)
#define FHD_B0_TAG(v)            FHD_FIELD(v, 8, 8)

/* Route and host commands, beat 0 (beats 1 and 2 carry address [127:64] and [63:0]) */
#define FHD_ROUTE_VRF(v)         FHD_FIELD(v, 16, 10)
#define FHD_ROUTE_FAMILY(v)      FHD_FIELD(v, 26, 1)
#define FHD_ROUTE_LENGTH(v)      FHD_FIELD(v, 32, 8)
#define FHD_ROUTE_NEXT_HOP(v)    FHD_FIELD(v, 40, 20)

/* ACL rule commands, beat 0 */
#define FHD_ACL_TUPLE(v)         FHD_FIELD(v, 16, 3)
#define FHD_ACL_VRF(v)           FHD_FIELD(v, 19, 10)
#define FHD_ACL_PROTO(v)         FHD_FIELD(v, 29, 8)
#define FHD_ACL_DSCP(v)          FHD_FIELD(v, 37, 6)
#define FHD_ACL_RANGE0(used, i)  FHD_FIELD(((used) << 6) | (i), 43, 7)
#define FHD_ACL_RANGE1(used, i)  FHD_FIELD(((used) << 6) | (i), 50, 7)
#define FHD_ACL_FAMILY(v)        FHD_FIELD(v, 57, 1)
/* beat 1 */
#define FHD_ACL_SPORT(v)         FHD_FIELD(v, 0, 16)
#define FHD_ACL_DPORT(v)         FHD_FIELD(v, 16, 16)
/* beats 2 to 5: source [127:64], [63:0], destination [127:64], [63:0]; beat 6 of an insert */
#define FHD_ACL_RULE_ID(v)       FHD_FIELD(v, 0, 14)
#define FHD_ACL_PRIORITY(v)      FHD_FIELD(v, 16, 16)
#define FHD_ACL_ACTION(v)        FHD_FIELD(v, 32, 8)

/* Tuple-mask command, beat 0 (beat 1 port masks as FHD_ACL_SPORT/DPORT, beats 2 to 5 address masks) */
#define FHD_MASK_TUPLE(v)        FHD_FIELD(v, 16, 3)
#define FHD_MASK_ENABLE(v)       FHD_FIELD(v, 19, 1)
#define FHD_MASK_FAMILY(v)       FHD_FIELD(v, 20, 1)
#define FHD_MASK_VRF(v)          FHD_FIELD(v, 21, 10)
#define FHD_MASK_PROTO(v)        FHD_FIELD(v, 31, 8)
#define FHD_MASK_DSCP(v)         FHD_FIELD(v, 39, 6)

/* Range-checker command, beat 0 */
#define FHD_RANGE_INDEX(v)       FHD_FIELD(v, 16, 6)
#define FHD_RANGE_FIELD(v)       FHD_FIELD(v, 24, 1)
#define FHD_RANGE_LOW(v)         FHD_FIELD(v, 32, 16)
#define FHD_RANGE_HIGH(v)        FHD_FIELD(v, 48, 16)

/* Completion beat */
#define FHD_CPL_OPCODE(w)        FHD_GET(w, 0, 8)
#define FHD_CPL_TAG(w)           FHD_GET(w, 8, 8)
#define FHD_CPL_STATUS(w)        FHD_GET(w, 16, 4)
#define FHD_CPL_CYCLES(w)        FHD_GET(w, 32, 16)
#define FHD_CPL_STASH(w)         FHD_GET(w, 48, 1)
#define FHD_CPL_MOVES(w)         FHD_GET(w, 49, 6)

#endif
