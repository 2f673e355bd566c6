// Control and status registers

module pfh_csr
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_LINES    = 8,
    parameter int unsigned NUM_FEEDS    = 4,
    parameter int unsigned NUM_ENGINES  = 4,
    parameter int unsigned STORE_BLOCKS = 4096,
    parameter int unsigned AXIL_AW      = 18
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [AXIL_AW-1:0] s_axil_awaddr,
    input  logic               s_axil_awvalid,
    output logic               s_axil_awready,
    input  logic [       31:0] s_axil_wdata,
    input  logic [        3:0] s_axil_wstrb,
    input  logic               s_axil_wvalid,
    output logic               s_axil_wready,
    output logic [        1:0] s_axil_bresp,
    output logic               s_axil_bvalid,
    input  logic               s_axil_bready,
    input  logic [AXIL_AW-1:0] s_axil_araddr,
    input  logic               s_axil_arvalid,
    output logic               s_axil_arready,
    output logic [       31:0] s_axil_rdata,
    output logic [        1:0] s_axil_rresp,
    output logic               s_axil_rvalid,
    input  logic               s_axil_rready,
    pfh_cfg_if.csr             cfg,
    pfh_ucode_if.csr           ucode,
    pfh_status_if.reader       status,
    pfh_cnt_if.counters        cnt
);

endmodule
