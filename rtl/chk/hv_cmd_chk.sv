// assertions sample the reset synchronously through disable iff, which is harmless
/* verilator lint_off SYNCASYNCNET */
module hv_cmd_chk
  import hv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    irq,
    input logic                    pready,
    input logic                    cmd_mif_rd_req_valid,
    input logic                    mif_cmd_rd_req_ready,
    input mem_req_t                cmd_mif_rd_req,
    input logic                    cmd_pic_start,
    input logic                    cmd_eng_clear,
    input logic                    cmd_mif_drain,
    input logic                    mif_cmd_idle,
    input logic                    cmd_tbl_wr_valid,
    input logic                    cmd_vld_slice_valid,
    input logic                    vld_cmd_slice_ready,
    input slice_cmd_t              cmd_vld_slice,
    input logic                    cmd_mvp_slice_valid,
    input logic       [SLOT_W-1:0] cmd_mvp_slot,
    input logic                    cmd_ref_wr_valid,
    input logic       [SLOT_W-1:0] cmd_ref_slot,
    input logic       [       8:0] cmd_ref_addr,

    // internal state
    input logic        [NUM_SLOTS-1:0] slot_busy,
    input logic                        slot_freed_valid,
    input logic        [NUM_SLOTS-1:0] slot_freed,
    input logic                        cpl_push,
    input logic        [          3:0] cpl_count,
    input logic                        picture_active,
    input logic                        slice_fifo_overflow,
    input logic                        tag_fifo_overflow,
    input logic                        ref_active,
    input logic        [   SLOT_W-1:0] ref_slot,
    input logic        [          5:0] ref_stored,
    input logic        [          5:0] ref_credit,
    input pic_struct_e                 pic_structure,
    input logic        [ MB_DIM_W-1:0] pic_width_mbs,
    input logic        [ MB_DIM_W-1:0] pic_height_mbs,
    input logic        [MB_ADDR_W-1:0] pic_mbs,

    // jpeg and mpeg-2 pictures and the table words before the start
    // only the standard, the fields that jpeg and mpeg-2 clear and the table word addresses are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input pic_cfg_t   cmd_pic_cfg,
    input fence_cfg_t cmd_fence_cfg,
    input tbl_wr_t    cmd_tbl_wr
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned PAGE_W = 12;

  // offset of the last beat inside the first page
  logic [PAGE_W:0] req_end;

  assign req_end = {1'b0, cmd_mif_rd_req.addr[PAGE_W-1:0]} + (PAGE_W + 1)'({cmd_mif_rd_req.len, 4'h0});

  // reset
  // checked from the second cycle of reset, because a simulation that starts with rst_n low
  // sees no falling edge and the flops take their reset values at the first clock
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready && !irq && !cmd_mif_rd_req_valid);

  // a started field picture or mbaff frame has an even height, and a picture counts its own
  // macroblocks
  logic start_field;
  logic [MB_DIM_W-1:0] start_rows;
  logic [MB_ADDR_W-1:0] start_mbs;

  assign start_field = (pic_structure == PIC_TOP) || (pic_structure == PIC_BOTTOM);
  assign start_rows  = start_field ? (pic_height_mbs >> 1) : pic_height_mbs;
  assign start_mbs   = MB_ADDR_W'(pic_width_mbs) * MB_ADDR_W'(start_rows);

  a_start_structure :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_pic_start |-> !((start_field || pic_structure == PIC_MBAFF) && pic_height_mbs[0]));
  a_start_mbs :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_pic_start |-> pic_mbs == start_mbs);

  // read requests
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_mif_rd_req_valid && !mif_cmd_rd_req_ready |=> cmd_mif_rd_req_valid &&
        $stable(
      cmd_mif_rd_req
  ));
  a_req_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_mif_rd_req_valid |-> cmd_mif_rd_req.addr[3:0] == '0 &&
        cmd_mif_rd_req.len < LEN_W'(MAX_BURST_BEATS));
  a_req_page :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_mif_rd_req_valid |-> !req_end[PAGE_W]);
  a_no_tag_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !tag_fifo_overflow);
  a_no_slice_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !slice_fifo_overflow);

  // slices, a held slice goes away only with an engine clear
  a_slice_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_vld_slice_valid && !vld_cmd_slice_ready |=> (cmd_vld_slice_valid &&
        $stable(
      cmd_vld_slice
  )) || $past(
      cmd_eng_clear
  ) || cmd_eng_clear);
  a_slice_in_picture :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_vld_slice_valid |-> picture_active);
  a_slice_slot_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_vld_slice_valid |-> slot_busy[cmd_vld_slice.slot]);
  a_notice_slot_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_mvp_slice_valid |-> slot_busy[cmd_mvp_slot]);
  a_offer_after_table :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_vld_slice_valid |-> !(ref_active && ref_slot == cmd_vld_slice.slot));

  // reference tables, words in ascending order with the weights possibly left out
  a_ref_slot_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_ref_wr_valid |-> slot_busy[cmd_ref_slot]);
  a_ref_word_order :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ref_wr_valid && $past(
      cmd_ref_wr_valid
  ) && cmd_ref_addr != '0 |-> cmd_ref_slot == $past(
      cmd_ref_slot
  ) && (cmd_ref_addr == $past(
      cmd_ref_addr
  ) + 1'b1 || (cmd_ref_addr == 9'd384 && $past(
      cmd_ref_addr
  ) == 9'd127)));
  a_ref_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) 7'(ref_stored) + 7'(ref_credit) <= 7'd32);

  a_free_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_freed_valid |-> (slot_freed & ~slot_busy) == '0);

  // picture control
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_pic_start |=> !cmd_pic_start);
  a_clear_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_eng_clear |-> cmd_mif_drain && mif_cmd_idle);
  a_table_before_start :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_tbl_wr_valid |-> !cmd_pic_start);
  a_cpl_room :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_push |-> cpl_count < 4'd8);

  // jpeg pictures have no dpb buffer and none of the h.264 fields
  logic jpeg_h264_fields;

  assign jpeg_h264_fields = cmd_pic_cfg.is_reference || cmd_pic_cfg.col_valid ||
      cmd_pic_cfg.conceal_ref_valid || cmd_pic_cfg.interlaced || cmd_pic_cfg.cabac ||
      (cmd_pic_cfg.structure != PIC_FRAME) || (cmd_pic_cfg.target != '0) ||
      (cmd_pic_cfg.out_fmt != OUT_NV12);

  a_jpeg_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_pic_start && cmd_pic_cfg.standard == STD_JPEG |-> cmd_fence_cfg.dpb_valid == '0 &&
        !jpeg_h264_fields);

  // mpeg-2 pictures are 4:2:0 frames or fields without the h.264 coding fields, and only they
  // carry mpeg2
  logic mpeg2_pic;
  logic mpeg2_h264_fields;

  assign mpeg2_pic = cmd_pic_cfg.standard == STD_MPEG2;
  assign mpeg2_h264_fields = cmd_pic_cfg.cabac || cmd_pic_cfg.transform_8x8_mode ||
      cmd_pic_cfg.constrained_intra_pred || cmd_pic_cfg.weighted_pred ||
      (cmd_pic_cfg.weighted_bipred_idc != '0) || cmd_pic_cfg.direct_8x8_inference ||
      (cmd_pic_cfg.cb_qp_offset != '0) || (cmd_pic_cfg.cr_qp_offset != '0) ||
      cmd_pic_cfg.col_valid || (cmd_pic_cfg.field_poc_delta != '0);

  a_mpeg2_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_pic_start && mpeg2_pic |-> cmd_pic_cfg.structure != PIC_MBAFF &&
        cmd_pic_cfg.chroma == CHROMA_420 && !mpeg2_h264_fields);
  a_mpeg2_cfg_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_pic_start && !mpeg2_pic |-> cmd_pic_cfg.mpeg2 == '0);
  a_mpeg2_table :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_tbl_wr_valid && mpeg2_pic |-> cmd_tbl_wr.addr < 10'd32);

  // table words in ascending order, the huffman words after the quantisation words
  logic          tbl_prev_valid;
  tbl_id_e       tbl_prev_id;
  logic    [9:0] tbl_prev_addr;
  logic          tbl_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_prev_valid <= 1'b0;
      tbl_prev_id <= TBL_SCALING;
      tbl_prev_addr <= '0;
    end else begin
      tbl_prev_valid <= cmd_tbl_wr_valid;
      tbl_prev_id <= cmd_tbl_wr.table_id;
      tbl_prev_addr <= cmd_tbl_wr.addr;
    end
  end

  assign tbl_next = ((cmd_tbl_wr.table_id == tbl_prev_id) &&
      (cmd_tbl_wr.addr == tbl_prev_addr + 1'b1)) || ((cmd_tbl_wr.table_id == TBL_HUFF) &&
      (tbl_prev_id == TBL_QUANT) && (cmd_tbl_wr.addr == '0) && (tbl_prev_addr == 10'd63));

  a_tbl_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_tbl_wr_valid && !tbl_prev_valid |-> cmd_tbl_wr.addr == '0 &&
        cmd_tbl_wr.table_id != TBL_HUFF);
  a_tbl_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_tbl_wr_valid && tbl_prev_valid |-> tbl_next);
  a_tbl_standard :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_tbl_wr_valid |-> (cmd_tbl_wr.table_id == TBL_SCALING) ==
        (cmd_pic_cfg.standard == STD_H264));

endmodule

bind hv_cmd hv_cmd_chk u_hv_cmd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .irq(irq),
    .pready(pready),
    .cmd_mif_rd_req_valid(cmd_mif_rd_req_valid),
    .mif_cmd_rd_req_ready(mif_cmd_rd_req_ready),
    .cmd_mif_rd_req(cmd_mif_rd_req),
    .cmd_pic_start(cmd_pic_start),
    .cmd_eng_clear(cmd_eng_clear),
    .cmd_mif_drain(cmd_mif_drain),
    .mif_cmd_idle(mif_cmd_idle),
    .cmd_tbl_wr_valid(cmd_tbl_wr_valid),
    .cmd_vld_slice_valid(cmd_vld_slice_valid),
    .vld_cmd_slice_ready(vld_cmd_slice_ready),
    .cmd_vld_slice(cmd_vld_slice),
    .slot_busy(u_slice.busy_q),
    .slot_freed_valid(vld_cmd_slot_free_valid || dbf_cmd_slot_free_valid),
    .slot_freed(u_slice.slot_freed),
    .cpl_push(u_ctx.push_valid),
    .cpl_count(u_ctx.ctx_cpl_count[u_ctx.push_stream]),
    .picture_active(u_pic.active_q),
    .slice_fifo_overflow(|(u_fetch.fifo_push & ~u_fetch.fifo_in_ready)),
    .tag_fifo_overflow(cmd_mif_rd_req_valid && mif_cmd_rd_req_ready && !u_fetch.tag_in_ready),
    .cmd_mvp_slice_valid(cmd_mvp_slice_valid),
    .cmd_mvp_slot(cmd_mvp_slice.slot),
    .cmd_ref_wr_valid(cmd_ref_wr_valid),
    .cmd_ref_slot(cmd_ref_wr.slot),
    .cmd_ref_addr(cmd_ref_wr.addr),
    .ref_active(u_ref.active_q),
    .ref_slot(u_ref.slot_q),
    .ref_stored(u_ref.stored_q),
    .ref_credit(u_ref.credit_q),
    .pic_structure(cmd_pic_cfg.structure),
    .pic_width_mbs(cmd_pic_cfg.width_mbs),
    .pic_height_mbs(cmd_pic_cfg.height_mbs),
    .pic_mbs(cmd_pic_cfg.pic_mbs),
    .cmd_pic_cfg(cmd_pic_cfg),
    .cmd_fence_cfg(cmd_fence_cfg),
    .cmd_tbl_wr(cmd_tbl_wr)
);

bind hv_cmd hv_apb_chk #(
    .ADDR_W  (16),
    .MAX_WAIT(8)
) u_hv_apb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr)
);
/* verilator lint_on SYNCASYNCNET */
