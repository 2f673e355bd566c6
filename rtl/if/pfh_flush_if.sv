// Flush progress of one feed

interface pfh_flush_if;
  import pfh_pkg::*;

  logic    tracker_busy;
  logic    sched_busy;
  logic    request_valid;
  logic    framer_busy;
  ticket_t framer_ticket;
  ticket_t output_ticket;

  modport gap(output request_valid);

  modport framer(output framer_busy, output framer_ticket, input output_ticket);

  modport record_seq(output output_ticket);

  modport monitor(
      input tracker_busy,
      input sched_busy,
      input request_valid,
      input framer_busy,
      input framer_ticket,
      input output_ticket
  );
endinterface
