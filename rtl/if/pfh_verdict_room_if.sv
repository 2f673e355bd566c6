// Room in the verdict queue of one source

interface pfh_verdict_room_if;
  logic room;

  modport fifo(output room);
endinterface
