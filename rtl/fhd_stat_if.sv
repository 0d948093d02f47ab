// Occupancy figures for the register file

interface fhd_stat_if;
  import fhd_pkg::*;

  logic [POOLS-1:0][POOL_FREE_W-1:0] pool_free;
  logic [STASH_COUNT_W-1:0]          stash_used;

  modport alloc(output pool_free);
  modport aupd(output stash_used);
  modport ctl(input pool_free, stash_used);
endinterface
