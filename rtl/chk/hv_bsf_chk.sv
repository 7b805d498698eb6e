// assertions sample the reset synchronously through disable iff, which is harmless
/* verilator lint_off SYNCASYNCNET */
module hv_bsf_chk
  import hv_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           cmd_eng_clear,
    input logic           vld_bsf_start_valid,
    input logic           bsf_vld_view_valid,
    input logic           vld_bsf_consume_valid,
    input logic     [5:0] vld_bsf_consume_bits,
    input logic           bsf_mif_rd_req_valid,
    input logic           mif_bsf_rd_req_ready,
    input mem_req_t       bsf_mif_rd_req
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

endmodule

bind hv_bsf hv_bsf_chk u_hv_bsf_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cmd_eng_clear        (cmd_eng_clear),
    .vld_bsf_start_valid  (vld_bsf_start_valid),
    .bsf_vld_view_valid   (bsf_vld_view_valid),
    .vld_bsf_consume_valid(vld_bsf_consume_valid),
    .vld_bsf_consume_bits (vld_bsf_consume_bits),
    .bsf_mif_rd_req_valid (bsf_mif_rd_req_valid),
    .mif_bsf_rd_req_ready (mif_bsf_rd_req_ready),
    .bsf_mif_rd_req       (bsf_mif_rd_req)
);
/* verilator lint_on SYNCASYNCNET */
