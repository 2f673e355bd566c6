// Microcode bank use of one framer

interface pfh_bank_use_if;
  import pfh_pkg::*;

  // Packet in the framer, by slot and bank
  logic  pkt_busy;
  slot_t pkt_slot;
  logic  pkt_bank;

  // Message issued to an engine
  logic  issue_valid;
  slot_t issue_slot;
  logic  issue_bank;

  modport framer(
      output pkt_busy,
      output pkt_slot,
      output pkt_bank,
      output issue_valid,
      output issue_slot,
      output issue_bank
  );
endinterface
