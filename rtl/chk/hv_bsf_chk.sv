// assertions sample the reset synchronously through disable iff, which is harmless
/* verilator lint_off SYNCASYNCNET */
module hv_bsf_chk
  import hv_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            cmd_eng_clear,
    input logic            vld_bsf_start_valid,
    input logic            bsf_vld_view_valid,
    input bsf_view_t       bsf_vld_view,
    input logic            vld_bsf_consume_valid,
    input logic      [5:0] vld_bsf_consume_bits,
    input logic            bsf_mif_rd_req_valid,
    input logic            mif_bsf_rd_req_ready,
    input mem_req_t        bsf_mif_rd_req
);

  // memory client rules
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      bsf_mif_rd_req_valid && !mif_bsf_rd_req_ready |=> bsf_mif_rd_req_valid && $stable(
      bsf_mif_rd_req
  ));
  a_req_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      bsf_mif_rd_req_valid |-> bsf_mif_rd_req.addr[3:0] == 4'h0);
  a_req_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      bsf_mif_rd_req_valid |-> bsf_mif_rd_req.len < LEN_W'(MAX_BURST_BEATS));
  a_req_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      bsf_mif_rd_req_valid |-> {1'b0, bsf_mif_rd_req.addr[11:4]} + {1'b0, bsf_mif_rd_req.len} < 9'd256);

  // consumer rules
  a_consume_on_view :
  assert property (@(posedge clk) disable iff (!rst_n)
      vld_bsf_consume_valid |-> bsf_vld_view_valid && !vld_bsf_start_valid);
  a_consume_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      vld_bsf_consume_valid |-> vld_bsf_consume_bits != 6'd0 && vld_bsf_consume_bits <= 6'd32);


  // zero counts agree with the window they were shifted with
  logic [VIEW_ZERO_OFFSETS-1:0] zeros_wrong;

  always_comb begin
    for (int offset = 0; offset < VIEW_ZERO_OFFSETS; offset++) begin
      logic [4:0] count;
      count = 5'd16;
      for (int b = 0; b < 16; b++) begin
        if (bsf_vld_view.window[48-offset+b]) begin
          count = 5'(15 - b);
        end
      end
      zeros_wrong[offset] = (bsf_vld_view.zeros[offset] != count);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_view;
  assign unused_view = ^{bsf_vld_view.window[15:0], bsf_vld_view.bit_pos, bsf_vld_view.bits_left,
                         bsf_vld_view.bits_left_exact, bsf_vld_view.trailing,
                         bsf_vld_view.overrun, bsf_vld_view.ue_len, bsf_vld_view.ue_valid,
                         bsf_vld_view.ue_value, bsf_vld_view.se_value};
  /* verilator lint_on UNUSEDSIGNAL */

  a_view_zeros :
  assert property (@(posedge clk) disable iff (!rst_n) bsf_vld_view_valid |-> zeros_wrong == '0);

endmodule

bind hv_bsf hv_bsf_chk u_hv_bsf_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cmd_eng_clear        (cmd_eng_clear),
    .vld_bsf_start_valid  (vld_bsf_start_valid),
    .bsf_vld_view_valid   (bsf_vld_view_valid),
    .bsf_vld_view         (bsf_vld_view),
    .vld_bsf_consume_valid(vld_bsf_consume_valid),
    .vld_bsf_consume_bits (vld_bsf_consume_bits),
    .bsf_mif_rd_req_valid (bsf_mif_rd_req_valid),
    .mif_bsf_rd_req_ready (mif_bsf_rd_req_ready),
    .bsf_mif_rd_req       (bsf_mif_rd_req)
);
/* verilator lint_on SYNCASYNCNET */
