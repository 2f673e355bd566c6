// Microcode write and message completion of one engine

interface pfh_engine_done_if;
  import pfh_pkg::*;

  logic  wr_done;
  logic  done_valid;
  slot_t done_slot;
  logic  done_bank;

  modport engine(output wr_done, output done_valid, output done_slot, output done_bank);
endinterface
