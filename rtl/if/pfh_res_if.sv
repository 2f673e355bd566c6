// Engine result to the record sequencer

interface pfh_res_if;
  import pfh_pkg::*;

  logic        valid;
  logic        ready;
  eng_result_t result;

  modport src(output valid, input ready, output result);

  modport dst(input valid, output ready, input result);
endinterface
