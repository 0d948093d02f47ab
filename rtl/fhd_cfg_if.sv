// Tuple mask and range checker configuration

interface fhd_cfg_if;
  import fhd_pkg::*;

  logic                                tuple_we;
  logic [TUPLE_W-1:0]                  tuple_index;
  tuple_cfg_t                          tuple_value;
  logic                                range_we;
  logic [RANGE_INDEX_W-1:0]            range_index;
  range_cfg_t                          range_value;
  tuple_cfg_t [ACL_TUPLES-1:0]         tuples;
  range_cfg_t [RANGES-1:0]             ranges;

  modport writer(
      output tuple_we, tuple_index, tuple_value, range_we, range_index, range_value,
      input tuples, ranges
  );
  modport holder(
      input tuple_we, tuple_index, tuple_value, range_we, range_index, range_value,
      output tuples, ranges
  );
  modport reader(input tuples, ranges);
endinterface
