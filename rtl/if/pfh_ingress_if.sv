// Filter to line FIFO

interface pfh_ingress_if;
  import pfh_pkg::*;

  // Admission
  logic       [    LEN_W:0] free_bytes;
  logic                     desc_room;
  logic                     start_valid;
  pkt_start_t               start;

  // Payload beats at lane 0
  logic                     beat_valid;
  logic                     beat_ready;
  logic       [LINE_DW-1:0] beat_data;
  logic       [        3:0] beat_bytes;
  logic                     beat_last;
  logic                     beat_error;

  // Line cycles of the two port beats a payload beat was cut from, and the
  // number of its low bytes that came from the earlier one
  cyc_t                     beat_stamp_early;
  cyc_t                     beat_stamp_late;
  logic       [        3:0] beat_split;

  // Payload bytes the filter holds that no payload beat carries yet, at
  // lane 0 and in the same form as a beat
  logic                     held_valid;
  logic       [LINE_DW-1:0] held_data;
  logic       [        3:0] held_bytes;
  logic                     held_last;
  cyc_t                     held_stamp_early;
  cyc_t                     held_stamp_late;
  logic       [        3:0] held_split;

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
      output beat_error,
      output beat_stamp_early,
      output beat_stamp_late,
      output beat_split,
      output held_valid,
      output held_data,
      output held_bytes,
      output held_last,
      output held_stamp_early,
      output held_stamp_late,
      output held_split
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
      input beat_error,
      input beat_stamp_early,
      input beat_stamp_late,
      input beat_split,
      input held_valid,
      input held_data,
      input held_bytes,
      input held_last,
      input held_stamp_early,
      input held_stamp_late,
      input held_split
  );
endinterface
