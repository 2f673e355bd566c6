// Inserted record, one queue per feed

interface pfh_ins_if;
  import pfh_pkg::*;

  logic      valid;
  logic      ready;
  ins_meta_t meta;

  modport src(output valid, input ready, output meta);

  modport dst(input valid, output ready, input meta);
endinterface
