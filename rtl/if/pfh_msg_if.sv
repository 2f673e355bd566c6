// Framed message, assembled at lane 0

interface pfh_msg_if;
  import pfh_pkg::*;

  logic              valid;
  logic              ready;
  msg_meta_t         meta;
  logic [MSG_DW-1:0] data;

  modport src(output valid, input ready, output meta, output data);

  modport dst(input valid, output ready, input meta, input data);
endinterface
