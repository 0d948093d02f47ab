/* Register header values for the testbench */

#include <stdint.h>
#include "../../sw/fhd_regs.h"

/* Keep C linkage when the simulator build compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Registers in the order of the register table */
static const uint32_t register_addresses[] = {
    FHD_REG_ID,          FHD_REG_VERSION,     FHD_REG_SCRATCH,    FHD_REG_CTRL,
    FHD_REG_STATUS,      FHD_REG_SWEEP_ROW,   FHD_REG_IRQ_STATUS, FHD_REG_IRQ_ENABLE,
    FHD_REG_LOOKUP_LO,   FHD_REG_LOOKUP_HI,   FHD_REG_CMD_COUNT,  FHD_REG_CMD_ERRORS,
    FHD_REG_ROUTES_V4,   FHD_REG_ROUTES_V6,   FHD_REG_HOST_ROUTES, FHD_REG_ACL_RULES,
    FHD_REG_STASH_USED,  FHD_REG_STASH_HIGH,  FHD_REG_UPDATE_MAX};

static const char *register_names[] = {
    "ID",        "VERSION",   "SCRATCH",   "CTRL",      "STATUS",     "SWEEP_ROW",  "IRQ_STATUS",
    "IRQ_ENABLE", "LOOKUP_LO", "LOOKUP_HI", "CMD_COUNT", "CMD_ERRORS", "ROUTES_V4",  "ROUTES_V6",
    "HOST_ROUTES", "ACL_RULES", "STASH_USED", "STASH_HIGH", "UPDATE_MAX"};

static const uint32_t opcodes[] = {
    FHD_OP_NOP,         FHD_OP_ROUTE_INSERT, FHD_OP_ROUTE_REPLACE, FHD_OP_ROUTE_DELETE,
    FHD_OP_HOST_INSERT, FHD_OP_HOST_REPLACE, FHD_OP_HOST_DELETE,   FHD_OP_ACL_INSERT,
    FHD_OP_ACL_DELETE,  FHD_OP_TUPLE_MASK,   FHD_OP_RANGE_WRITE};

static const uint32_t opcode_beats[] = {
    FHD_BEATS_NOP,        FHD_BEATS_ROUTE,      FHD_BEATS_ROUTE,      FHD_BEATS_ROUTE,
    FHD_BEATS_HOST,       FHD_BEATS_HOST,       FHD_BEATS_HOST,       FHD_BEATS_ACL_INSERT,
    FHD_BEATS_ACL_DELETE, FHD_BEATS_TUPLE_MASK, FHD_BEATS_RANGE_WRITE};

static const uint32_t statuses[] = {
    FHD_ST_OK,         FHD_ST_EXISTS,      FHD_ST_NOT_FOUND,  FHD_ST_NO_SPACE,  FHD_ST_TABLE_FULL,
    FHD_ST_BAD_OPCODE, FHD_ST_BAD_LENGTH,  FHD_ST_BAD_TUPLE,  FHD_ST_TUPLE_BUSY, FHD_ST_BAD_ROW};

/* Every field macro applied to all ones, so its mask shows the bit positions */
static const uint64_t field_masks[] = {
    FHD_B0_OPCODE(~0ull),     FHD_B0_TAG(~0ull),        FHD_ROUTE_VRF(~0ull),
    FHD_ROUTE_FAMILY(~0ull),  FHD_ROUTE_LENGTH(~0ull),  FHD_ROUTE_NEXT_HOP(~0ull),
    FHD_ACL_TUPLE(~0ull),     FHD_ACL_VRF(~0ull),       FHD_ACL_PROTO(~0ull),
    FHD_ACL_DSCP(~0ull),      FHD_ACL_RANGE0(1ull, 63ull), FHD_ACL_RANGE1(1ull, 63ull),
    FHD_ACL_FAMILY(~0ull),    FHD_ACL_SPORT(~0ull),     FHD_ACL_DPORT(~0ull),
    FHD_ACL_RULE_ID(~0ull),   FHD_ACL_PRIORITY(~0ull),  FHD_ACL_ACTION(~0ull),
    FHD_MASK_TUPLE(~0ull),    FHD_MASK_ENABLE(~0ull),   FHD_MASK_FAMILY(~0ull),
    FHD_MASK_VRF(~0ull),      FHD_MASK_PROTO(~0ull),    FHD_MASK_DSCP(~0ull),
    FHD_RANGE_INDEX(~0ull),   FHD_RANGE_FIELD(~0ull),   FHD_RANGE_LOW(~0ull),
    FHD_RANGE_HIGH(~0ull)};

#define COUNT(array) ((int)(sizeof(array) / sizeof((array)[0])))

/* Tables */
int fhd_dpi_register_count(void) { return COUNT(register_addresses); }
unsigned int fhd_dpi_register_address(int index) { return register_addresses[index]; }
const char *fhd_dpi_register_name(int index) { return register_names[index]; }
unsigned int fhd_dpi_pool_free_address(int pool) { return FHD_REG_POOL_FREE(pool); }
int fhd_dpi_pools(void) { return (int)FHD_POOLS; }
unsigned int fhd_dpi_id_value(void) { return FHD_ID_VALUE; }
unsigned int fhd_dpi_version_value(void) { return FHD_VERSION_VALUE; }
unsigned int fhd_dpi_sweep_rows(void) { return FHD_SWEEP_ROWS; }
unsigned int fhd_dpi_lookup_latency(void) { return FHD_LOOKUP_LATENCY; }
unsigned int fhd_dpi_ctrl_clear(void) { return FHD_CTRL_COUNTER_CLEAR; }
unsigned int fhd_dpi_status_bits(int index) {
  return index == 0 ? FHD_STATUS_SWEEP : index == 1 ? FHD_STATUS_CMD_BUSY : FHD_STATUS_LOOKUP_ON;
}
unsigned int fhd_dpi_irq_bits(int index) {
  return index == 0 ? FHD_IRQ_CMD_ERROR : index == 1 ? FHD_IRQ_SWEEP_DONE : FHD_IRQ_STASH_SPILL;
}
int fhd_dpi_opcode_count(void) { return COUNT(opcodes); }
unsigned int fhd_dpi_opcode(int index) { return opcodes[index]; }
unsigned int fhd_dpi_opcode_beats(int index) { return opcode_beats[index]; }
int fhd_dpi_status_count(void) { return COUNT(statuses); }
unsigned int fhd_dpi_status(int index) { return statuses[index]; }
int fhd_dpi_field_count(void) { return COUNT(field_masks); }
unsigned long long fhd_dpi_field_mask(int index) { return field_masks[index]; }

/* Beat builders */
unsigned long long fhd_dpi_route_beat0(unsigned int opcode, unsigned int tag, unsigned int vrf,
                                       unsigned int family, unsigned int length,
                                       unsigned int next_hop) {
  return FHD_B0_OPCODE(opcode) | FHD_B0_TAG(tag) | FHD_ROUTE_VRF(vrf) | FHD_ROUTE_FAMILY(family) |
         FHD_ROUTE_LENGTH(length) | FHD_ROUTE_NEXT_HOP(next_hop);
}

unsigned long long fhd_dpi_acl_beat0(unsigned int opcode, unsigned int tag, unsigned int tuple,
                                     unsigned int vrf, unsigned int proto, unsigned int dscp,
                                     unsigned int range0_used, unsigned int range0_index,
                                     unsigned int range1_used, unsigned int range1_index,
                                     unsigned int family) {
  return FHD_B0_OPCODE(opcode) | FHD_B0_TAG(tag) | FHD_ACL_TUPLE(tuple) | FHD_ACL_VRF(vrf) |
         FHD_ACL_PROTO(proto) | FHD_ACL_DSCP(dscp) |
         FHD_ACL_RANGE0((uint64_t)range0_used, (uint64_t)range0_index) |
         FHD_ACL_RANGE1((uint64_t)range1_used, (uint64_t)range1_index) | FHD_ACL_FAMILY(family);
}

unsigned long long fhd_dpi_ports_beat(unsigned int sport, unsigned int dport) {
  return FHD_ACL_SPORT(sport) | FHD_ACL_DPORT(dport);
}

unsigned long long fhd_dpi_acl_beat6(unsigned int rule_id, unsigned int priority,
                                     unsigned int action) {
  return FHD_ACL_RULE_ID(rule_id) | FHD_ACL_PRIORITY(priority) | FHD_ACL_ACTION(action);
}

unsigned long long fhd_dpi_mask_beat0(unsigned int tag, unsigned int tuple, unsigned int enable,
                                      unsigned int family, unsigned int vrf, unsigned int proto,
                                      unsigned int dscp) {
  return FHD_B0_OPCODE(FHD_OP_TUPLE_MASK) | FHD_B0_TAG(tag) | FHD_MASK_TUPLE(tuple) |
         FHD_MASK_ENABLE(enable) | FHD_MASK_FAMILY(family) | FHD_MASK_VRF(vrf) |
         FHD_MASK_PROTO(proto) | FHD_MASK_DSCP(dscp);
}

unsigned long long fhd_dpi_range_beat0(unsigned int tag, unsigned int index, unsigned int field,
                                       unsigned int low, unsigned int high) {
  return FHD_B0_OPCODE(FHD_OP_RANGE_WRITE) | FHD_B0_TAG(tag) | FHD_RANGE_INDEX(index) |
         FHD_RANGE_FIELD(field) | FHD_RANGE_LOW(low) | FHD_RANGE_HIGH(high);
}

unsigned long long fhd_dpi_nop_beat0(unsigned int tag) {
  return FHD_B0_OPCODE(FHD_OP_NOP) | FHD_B0_TAG(tag);
}

/* Completion fields */
unsigned int fhd_dpi_cpl_opcode(unsigned long long word) { return FHD_CPL_OPCODE(word); }
unsigned int fhd_dpi_cpl_tag(unsigned long long word) { return FHD_CPL_TAG(word); }
unsigned int fhd_dpi_cpl_status(unsigned long long word) { return FHD_CPL_STATUS(word); }
unsigned int fhd_dpi_cpl_cycles(unsigned long long word) { return FHD_CPL_CYCLES(word); }
unsigned int fhd_dpi_cpl_stash(unsigned long long word) { return FHD_CPL_STASH(word); }
unsigned int fhd_dpi_cpl_moves(unsigned long long word) { return FHD_CPL_MOVES(word); }

#ifdef __cplusplus
}
#endif
