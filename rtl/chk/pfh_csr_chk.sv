// Control and status checker

module pfh_csr_chk
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_FEEDS   = 4,
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned AXIL_AW     = 18
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input logic [AXIL_AW-1:0] s_axil_awaddr,
    input logic               s_axil_awvalid,
    input logic               s_axil_awready,
    input logic [       31:0] s_axil_wdata,
    input logic               s_axil_wvalid,
    input logic               s_axil_wready,
    input logic [        1:0] s_axil_bresp,
    input logic               s_axil_bvalid,
    input logic               s_axil_bready,
    input logic [AXIL_AW-1:0] s_axil_araddr,
    input logic               s_axil_arvalid,
    input logic               s_axil_arready,
    input logic [       31:0] s_axil_rdata,
    input logic [        1:0] s_axil_rresp,
    input logic               s_axil_rvalid,
    input logic               s_axil_rready,

    // Match table commit
    input logic mt_wr_valid,

    // Microcode writes
    input logic                        uc_valid,
    input logic      [    UADDR_W-1:0] uc_addr,
    input uword_t                      uc_data,
    input logic                        jt_valid,
    input logic      [    JADDR_W-1:0] jt_addr,
    input jt_entry_t                   jt_data,
    input logic      [NUM_ENGINES-1:0] wr_done,

    // Bank use
    input logic  [PROTO_SLOTS-1:0] active_bank,
    input logic  [PROTO_SLOTS-1:0] shadow_busy,
    input logic                    swap_valid,
    input logic  [PROTO_SLOTS-1:0] swap_mask,
    input logic  [  NUM_FEEDS-1:0] issue_valid,
    input slot_t                   issue_slot [  NUM_FEEDS],
    input logic  [  NUM_FEEDS-1:0] issue_bank,
    input logic  [NUM_ENGINES-1:0] done_valid,
    input slot_t                   done_slot  [NUM_ENGINES],
    input logic  [NUM_ENGINES-1:0] done_bank
);

  localparam int unsigned INFLIGHT_MAX = 1023;

  // Checker state
  logic                   aw_taken;
  logic                   w_taken;
  logic                   ar_taken;
  logic [NUM_ENGINES-1:0] engines_done;
  int                     inflight     [PROTO_SLOTS][2];
  int                     inflight_next[PROTO_SLOTS][2];

  // Track accepted requests until their response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_taken <= 1'b0;
      w_taken  <= 1'b0;
      ar_taken <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_taken <= 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_taken <= 1'b1;
      if (s_axil_bvalid && s_axil_bready) begin
        aw_taken <= 1'b0;
        w_taken  <= 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) ar_taken <= 1'b1;
      if (s_axil_rvalid && s_axil_rready) ar_taken <= 1'b0;
    end
  end

  // Track engines that took the held write
  always_ff @(posedge clk) begin
    if (!rst_n || !(uc_valid || jt_valid)) engines_done <= '0;
    else engines_done <= engines_done | wr_done;
  end

  // Count messages in flight per slot and bank
  always_comb begin
    for (int s = 0; s < PROTO_SLOTS; s++) begin
      for (int b = 0; b < 2; b++) begin
        inflight_next[s][b] = inflight[s][b];
        for (int f = 0; f < NUM_FEEDS; f++) begin
          if (issue_valid[f] && issue_slot[f] == SLOT_W'(s) && issue_bank[f] == b[0]) begin
            inflight_next[s][b] = inflight_next[s][b] + 1;
          end
        end
        for (int e = 0; e < NUM_ENGINES; e++) begin
          if (done_valid[e] && done_slot[e] == SLOT_W'(s) && done_bank[e] == b[0]) begin
            inflight_next[s][b] = inflight_next[s][b] - 1;
          end
        end
      end
    end
  end

  // Update the counts
  always_ff @(posedge clk) begin
    for (int s = 0; s < PROTO_SLOTS; s++) begin
      for (int b = 0; b < 2; b++) begin
        if (!rst_n) inflight[s][b] <= 0;
        else inflight[s][b] <= inflight_next[s][b];
      end
    end
  end

  // Master holds a request until it is taken
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("AW request dropped or changed before awready");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ))
  else $error("W beat dropped or changed before wready");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("AR request dropped or changed before arready");

  // Responses stay stable until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("B response dropped or changed before bready");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("R response dropped or changed before rready");

  // One write and one read at a time
  a_one_aw :
  assert property (@(posedge clk) disable iff (!rst_n) aw_taken |-> !s_axil_awready)
  else $error("second write address accepted");

  a_one_w :
  assert property (@(posedge clk) disable iff (!rst_n) w_taken |-> !s_axil_wready)
  else $error("second write data accepted");

  a_one_ar :
  assert property (@(posedge clk) disable iff (!rst_n) ar_taken |-> !s_axil_arready)
  else $error("second read address accepted");

  a_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_taken && w_taken)
  else $error("write response without a write");

  a_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_taken)
  else $error("read response without a read");

  a_bresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp inside {2'd0, 2'd2})
  else $error("write response other than OKAY or SLVERR");

  a_rresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rresp inside {2'd0, 2'd2})
  else $error("read response other than OKAY or SLVERR");

  // Match commit is a single pulse
  a_match_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) mt_wr_valid |=> !mt_wr_valid)
  else $error("match table write held for more than one cycle");

  // Microcode writes go one at a time to the shadow bank, held until every engine took them
  a_one_table :
  assert property (@(posedge clk) disable iff (!rst_n) !(uc_valid && jt_valid))
  else $error("microcode and jump table writes at once");

  a_uc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      uc_valid && !(&(engines_done | wr_done)) |=> uc_valid && $stable(
      uc_addr
  ) && $stable(
      uc_data
  ))
  else $error("microcode write dropped or changed before every engine took it");

  a_jt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      jt_valid && !(&(engines_done | wr_done)) |=> jt_valid && $stable(
      jt_addr
  ) && $stable(
      jt_data
  ))
  else $error("jump table write dropped or changed before every engine took it");

  a_uc_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      uc_valid |-> uc_addr[UADDR_W-1] != active_bank[uc_addr[UADDR_W-2-:SLOT_W]] &&
      !shadow_busy[uc_addr[UADDR_W-2-:SLOT_W]])
  else $error("microcode write to an active or busy bank");

  a_jt_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      jt_valid |-> jt_addr[JADDR_W-1] != active_bank[jt_addr[JADDR_W-2-:SLOT_W]] &&
      !shadow_busy[jt_addr[JADDR_W-2-:SLOT_W]])
  else $error("jump table write to an active or busy bank");

  a_no_write_on_swap :
  assert property (@(posedge clk) disable iff (!rst_n) swap_valid |-> !uc_valid && !jt_valid)
  else $error("bank swap during a microcode write");

  // A swap never flips a busy slot
  a_swap_idle :
  assert property (@(posedge clk) disable iff (!rst_n) swap_valid |-> (swap_mask & shadow_busy) == '0)
  else $error("swap of a busy slot");

  // Messages in flight stay in range
  for (genvar s = 0; s < PROTO_SLOTS; s++) begin : g_slot
    for (genvar b = 0; b < 2; b++) begin : g_bank
      a_inflight_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          inflight[s][b] >= 0 && inflight[s][b] <= INFLIGHT_MAX)
      else $error("messages in flight out of range on slot %0d bank %0d", s, b);

      a_inflight_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
          inflight[s][b] != 0 && active_bank[s] != b[0] |-> shadow_busy[s])
      else $error("shadow bank of slot %0d not busy with messages in flight", s);
    end
  end

endmodule

bind pfh_csr pfh_csr_chk #(
    .NUM_FEEDS  (NUM_FEEDS),
    .NUM_ENGINES(NUM_ENGINES),
    .AXIL_AW    (AXIL_AW)
) u_csr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .mt_wr_valid   (cfg.mt_wr_valid),
    .uc_valid      (ucode.uc_valid),
    .uc_addr       (ucode.uc_addr),
    .uc_data       (ucode.uc_data),
    .jt_valid      (ucode.jt_valid),
    .jt_addr       (ucode.jt_addr),
    .jt_data       (ucode.jt_data),
    .wr_done       (ucode.wr_done),
    .active_bank   (active_bank),
    .shadow_busy   (shadow_busy),
    .swap_valid    (swap_valid),
    .swap_mask     (swap_mask),
    .issue_valid   (ucode.issue_valid),
    .issue_slot    (ucode.issue_slot),
    .issue_bank    (ucode.issue_bank),
    .done_valid    (ucode.done_valid),
    .done_slot     (ucode.done_slot),
    .done_bank     (ucode.done_bank)
);
