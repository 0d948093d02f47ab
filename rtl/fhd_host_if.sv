// Host table probe and lookup tag, valid at OFS_PROBE

interface fhd_host_if;
  import fhd_pkg::*;

  logic                                    valid;
  logic [TAG_W-1:0]                        tag;
  logic                                    enable;
  logic [VRF_W-1:0]                        vrf;
  logic [ADDR_W-1:0]                       addr;
  logic [HOST_WAYS-1:0][HOST_INDEX_W-1:0]  bucket;

  modport key(output valid, tag, enable, vrf, addr, bucket);
  modport res(input valid, tag, enable, vrf, addr, bucket);
endinterface
