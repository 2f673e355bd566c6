// Packet stream at 16 bytes a cycle

interface pfh_path_if;
  import pfh_pkg::*;

  logic               valid;
  logic               ready;
  logic [PATH_DW-1:0] data;
  logic [PATH_NB_W-1:0] nbytes;
  logic               first;
  logic               last;
  logic               error;
  path_meta_t         meta;

  modport src(
      output valid,
      input ready,
      output data,
      output nbytes,
      output first,
      output last,
      output error,
      output meta
  );

  modport dst(
      input valid,
      output ready,
      input data,
      input nbytes,
      input first,
      input last,
      input error,
      input meta
  );
endinterface
