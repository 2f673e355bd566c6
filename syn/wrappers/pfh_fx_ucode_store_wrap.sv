// Microcode store synthesis wrapper

module pfh_fx_ucode_store_wrap
  import pfh_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_LINES   = 8,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned STORE_KIB   = 256,
    parameter int unsigned STORE_BANKS = 4
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        uc_valid,
    input  logic      [    UADDR_W-1:0] uc_addr,
    input  uword_t                      uc_data,
    input  logic                        jt_valid,
    input  logic      [    JADDR_W-1:0] jt_addr,
    input  jt_entry_t                   jt_data,
    input  logic      [PROTO_SLOTS-1:0] active_bank,
    output logic                        write_done,
    input  logic                        fetch_en,
    input  logic      [    UADDR_W-1:0] fetch_addr,
    output uword_t                      fetch_data,
    output logic                        fetch_stolen,
    input  logic                        lookup_en,
    input  logic      [    JADDR_W-1:0] lookup_addr,
    output jt_entry_t                   lookup_data,
    output logic                        lookup_stolen
);

  pfh_ucode_if #(
      .NUM_FEEDS  (NUM_FEEDS),
      .NUM_ENGINES(NUM_ENGINES)
  ) ucode ();

  // Connect the microcode and jump table writes
  assign ucode.uc_valid    = uc_valid;
  assign ucode.uc_addr     = uc_addr;
  assign ucode.uc_data     = uc_data;
  assign ucode.jt_valid    = jt_valid;
  assign ucode.jt_addr     = jt_addr;
  assign ucode.jt_data     = jt_data;
  assign ucode.active_bank = active_bank;

  pfh_fx_ucode_store u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .ucode        (ucode),
      .write_done   (write_done),
      .fetch_en     (fetch_en),
      .fetch_addr   (fetch_addr),
      .fetch_data   (fetch_data),
      .fetch_stolen (fetch_stolen),
      .lookup_en    (lookup_en),
      .lookup_addr  (lookup_addr),
      .lookup_data  (lookup_data),
      .lookup_stolen(lookup_stolen)
  );
endmodule
