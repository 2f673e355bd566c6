// Filter to line FIFO

interface pfh_ingress_if;
  import pfh_pkg::*;

  // Admission
  logic [LEN_W:0] free_bytes;
  logic           desc_room;
  logic           start_valid;
  pkt_start_t     start;

  // Payload beats at lane 0
  logic               beat_valid;
  logic               beat_ready;
  logic [LINE_DW-1:0] beat_data;
  logic [3:0]         beat_bytes;
  logic               beat_last;
  logic               beat_error;

  modport filter(
      input free_bytes,
      input desc_room,
      output start_valid,
      output start,
      output beat_valid,
      input beat_ready,
      output beat_data,
      output beat_bytes,
      output beat_last,
      output beat_error
  );

  modport fifo(
      output free_bytes,
      input start_valid,
      input start,
      input beat_valid,
      output beat_ready,
      input beat_data,
      input beat_bytes,
      input beat_last,
      input beat_error
  );

  modport snoop(
      output desc_room,
      input start_valid,
      input start,
      input beat_valid,
      input beat_ready,
      input beat_data,
      input beat_bytes,
      input beat_last,
      input beat_error
  );
endinterface
