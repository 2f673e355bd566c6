// Microcode and jump table writes, and bank use

interface pfh_ucode_if #(
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4
);
  import pfh_pkg::*;

  // Shadow bank writes, broadcast to every engine
  logic                        uc_valid;
  logic      [    UADDR_W-1:0] uc_addr;
  uword_t                      uc_data;
  logic                        jt_valid;
  logic      [    JADDR_W-1:0] jt_addr;
  jt_entry_t                   jt_data;
  logic      [NUM_ENGINES-1:0] wr_done;

  // Active bank of each protocol slot
  logic      [PROTO_SLOTS-1:0] active_bank;

  // Packet in a framer, by slot and bank
  logic      [  NUM_FEEDS-1:0] pkt_busy;
  slot_t                       pkt_slot    [  NUM_FEEDS];
  logic      [  NUM_FEEDS-1:0] pkt_bank;

  // Messages issued by framers and completed by engines
  logic      [  NUM_FEEDS-1:0] issue_valid;
  slot_t                       issue_slot  [  NUM_FEEDS];
  logic      [  NUM_FEEDS-1:0] issue_bank;
  logic      [NUM_ENGINES-1:0] done_valid;
  slot_t                       done_slot   [NUM_ENGINES];
  logic      [NUM_ENGINES-1:0] done_bank;

  modport csr(
      output uc_valid,
      output uc_addr,
      output uc_data,
      output jt_valid,
      output jt_addr,
      output jt_data,
      input wr_done,
      output active_bank,
      input pkt_busy,
      input pkt_slot,
      input pkt_bank,
      input issue_valid,
      input issue_slot,
      input issue_bank,
      input done_valid,
      input done_slot,
      input done_bank
  );

  modport engine(
      input uc_valid,
      input uc_addr,
      input uc_data,
      input jt_valid,
      input jt_addr,
      input jt_data,
      input active_bank
  );

  modport framer(input active_bank);
endinterface
