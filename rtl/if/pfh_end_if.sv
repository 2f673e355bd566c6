// End report of an emitted or drained packet

interface pfh_end_if;
  import pfh_pkg::*;

  logic        valid;
  logic        ready;
  end_report_t report;

  modport framer(output valid, input ready, output report);

  modport tracker(input valid, output ready, input report);
endinterface
