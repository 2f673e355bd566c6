// One-read one-write RAM with macro read timing

// Stands in for the RAM wrapper in the proofs. Its read data is free in every cycle that does
// not follow a read, as from the macros, where the wrapper's flops would hold it.
module pfh_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] mem       [DEPTH];
  logic [WIDTH-1:0] read_word;
  logic             read_last;
  logic [WIDTH-1:0] free_word;

  // Draw a free word in every cycle. The source is read by the Verilog frontend, since slang
  // knows no $anyseq.
  for (genvar i = 0; i < WIDTH; i++) begin : g_free
    pfh_free_bit u_free (.value(free_word[i]));
  end

  // Write port
  always_ff @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

  // Read port, old data on a same-address collision
  always_ff @(posedge clk) begin
    read_last <= rd_en;
    if (rd_en) read_word <= mem[rd_addr];
  end

  assign rd_data = read_last ? read_word : free_word;

endmodule
