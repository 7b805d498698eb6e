// assertions sample the reset synchronously through disable iff, which is harmless
/* verilator lint_off SYNCASYNCNET */
module hv_bsf_chk
  import hv_pkg::*;
  import hv_bsf_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           cmd_pic_start,
    input logic           cmd_eng_clear,
    input logic           vld_bsf_start_valid,
    input logic           bsf_vld_view_valid,
    input bsf_view_t      bsf_vld_view,
    input logic           vld_bsf_consume_valid,
    input logic     [5:0] vld_bsf_consume_bits,
    input logic           bsf_mif_rd_req_valid,
    input logic           mif_bsf_rd_req_ready,
    input mem_req_t       bsf_mif_rd_req,

    input logic             vld_bsf_search_valid,
    input bsf_find_e        search_kind,
    input logic       [4:0] search_zeros,
    input logic             bsf_vld_found_valid,
    input bsf_found_t       bsf_vld_found,
    input logic       [5:0] scan_replay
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

  // search handshake
  logic search_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_pending <= 1'b0;
    end else if (vld_bsf_start_valid || cmd_pic_start || cmd_eng_clear) begin
      search_pending <= 1'b0;
    end else if (vld_bsf_search_valid) begin
      search_pending <= 1'b1;
    end else if (bsf_vld_found_valid) begin
      search_pending <= 1'b0;
    end
  end

  a_search_on_view :
  assert property (@(posedge clk) disable iff (!rst_n)
      vld_bsf_search_valid |-> bsf_vld_view_valid && !vld_bsf_consume_valid && !vld_bsf_start_valid
      && !search_pending);
  a_search_zeros :
  assert property (@(posedge clk) disable iff (!rst_n)
      vld_bsf_search_valid && search_kind == BSF_FIND_RESYNC |->
      search_zeros >= 5'(RESYNC_ZEROS_MIN) && search_zeros <= 5'(RESYNC_ZEROS_MAX));
  a_found_once :
  assert property (@(posedge clk) disable iff (!rst_n) bsf_vld_found_valid |-> search_pending);
  a_no_view_in_search :
  assert property (@(posedge clk) disable iff (!rst_n) search_pending |-> !bsf_vld_view_valid);
  a_search_drops_view :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      vld_bsf_search_valid |=> !bsf_vld_view_valid);
  a_found_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      bsf_vld_found_valid && !bsf_vld_found.found |-> bsf_vld_found.code == 8'h00);
  a_replay_depth :
  assert property (@(posedge clk) disable iff (!rst_n) scan_replay <= 6'd24);

endmodule

bind hv_bsf hv_bsf_chk u_hv_bsf_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cmd_pic_start        (cmd_pic_start),
    .cmd_eng_clear        (cmd_eng_clear),
    .vld_bsf_start_valid  (vld_bsf_start_valid),
    .bsf_vld_view_valid   (bsf_vld_view_valid),
    .bsf_vld_view         (bsf_vld_view),
    .vld_bsf_consume_valid(vld_bsf_consume_valid),
    .vld_bsf_consume_bits (vld_bsf_consume_bits),
    .bsf_mif_rd_req_valid (bsf_mif_rd_req_valid),
    .mif_bsf_rd_req_ready (mif_bsf_rd_req_ready),
    .bsf_mif_rd_req       (bsf_mif_rd_req),
    .vld_bsf_search_valid (vld_bsf_search_valid),
    .search_kind          (vld_bsf_search.kind),
    .search_zeros         (vld_bsf_search.zeros),
    .bsf_vld_found_valid  (bsf_vld_found_valid),
    .bsf_vld_found        (bsf_vld_found),
    .scan_replay          (u_scan.replay)
);
/* verilator lint_on SYNCASYNCNET */
