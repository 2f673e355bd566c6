// Ingress filter cover points

module pfh_ingress_filter_cover
  import pfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      v2_valid,
    input logic                      v2_decide,
    input logic                      e_known,
    input logic [INGRESS_WIDX_W-1:0] e_half,
    input logic                      decision,
    input logic [               1:0] early_class,
    input logic [               1:0] late_class,
    input logic                      sum_ok,
    input logic                      hit
);

  // Half-word index just past the ethertype
  localparam logic [INGRESS_WIDX_W-1:0] HALF_UNTAGGED = INGRESS_WIDX_W'(7);
  localparam logic [INGRESS_WIDX_W-1:0] HALF_ONE_TAG = INGRESS_WIDX_W'(9);
  localparam logic [INGRESS_WIDX_W-1:0] HALF_TWO_TAGS = INGRESS_WIDX_W'(11);
  localparam logic [1:0] CLASS_PASS = 2'd0;

  logic parsed;
  logic checked;

  assign parsed = rst_n && v2_valid && v2_decide && e_known;
  assign checked = rst_n && decision && (early_class == CLASS_PASS) && sum_ok && (late_class == CLASS_PASS);

  // Tags in front of the ethertype
  c_vlan_none :
  cover property (@(posedge clk) parsed && (e_half == HALF_UNTAGGED));

  c_vlan_one :
  cover property (@(posedge clk) parsed && (e_half == HALF_ONE_TAG));

  c_vlan_two :
  cover property (@(posedge clk) parsed && (e_half == HALF_TWO_TAGS));

  // Filter outcomes
  c_checksum_bad :
  cover property (@(posedge clk) rst_n && decision && (early_class == CLASS_PASS) && !sum_ok);

  c_no_match :
  cover property (@(posedge clk) checked && !hit);

endmodule

bind pfh_ingress_filter pfh_ingress_filter_cover u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .v2_valid   (v2_valid),
    .v2_decide  (v2_decide),
    .e_known    (v2_hdr.e_known),
    .e_half     (v2_hdr.e_half),
    .decision   (decision),
    .early_class(2'(v3_dec.early)),
    .late_class (2'(v3_dec.late)),
    .sum_ok     (sum_ok),
    .hit        (hit_cur.hit)
);
