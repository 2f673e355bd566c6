// Drain request from a feed scheduler to the store

interface pfh_drain_if;
  import pfh_pkg::*;

  logic start_valid;
  logic start_ready;
  blk_t head;
  blk_t tail;

  modport sched(output start_valid, input start_ready, output head, output tail);

  modport store(input start_valid, output start_ready, input head, input tail);
endinterface
