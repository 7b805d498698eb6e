module hv_cmd
  import hv_pkg::*;
  import hv_cmd_pkg::*;
#(
    parameter bit AVC_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // apb4 slave
    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    // memory read client
    output logic       cmd_mif_rd_req_valid,
    input  logic       mif_cmd_rd_req_ready,
    output mem_req_t   cmd_mif_rd_req,
    input  logic       mif_cmd_rd_rsp_valid,
    input  mem_rdata_t mif_cmd_rd_rsp,

    // picture control
    output logic               cmd_pic_start,
    output pic_cfg_t           cmd_pic_cfg,
    output fence_cfg_t         cmd_fence_cfg,
    output logic               cmd_eng_clear,
    output logic               cmd_mif_drain,
    output logic               cmd_mcf_invalidate,
    output logic signed [31:0] cmd_mvp_poc,
    output logic               cmd_tbl_wr_valid,
    output tbl_wr_t            cmd_tbl_wr,

    // slices
    output logic                     cmd_vld_slice_valid,
    input  logic                     vld_cmd_slice_ready,
    output slice_cmd_t               cmd_vld_slice,
    output logic                     cmd_mvp_slice_valid,
    output slice_cmd_t               cmd_mvp_slice,
    output logic                     cmd_ref_wr_valid,
    output ref_tbl_wr_t              cmd_ref_wr,
    input  logic                     vld_cmd_slot_free_valid,
    input  logic        [SLOT_W-1:0] vld_cmd_slot_free,
    input  logic                     dbf_cmd_slot_free_valid,
    input  logic        [SLOT_W-1:0] dbf_cmd_slot_free,

    // results
    input logic          vld_cmd_result_valid,
    input parse_result_t vld_cmd_result,
    input logic          dbf_cmd_pic_done,

    // idles
    input logic bsf_cmd_idle,
    input logic vld_cmd_idle,
    input logic itq_cmd_idle,
    input logic ipred_cmd_idle,
    input logic dbf_cmd_idle,
    input logic nbr_cmd_idle,
    input logic mvp_cmd_idle,
    input logic mcf_cmd_idle,
    input logic interp_cmd_idle,
    input logic mif_cmd_idle,

    // errors
    input logic [NUM_RD_CLIENTS-1:0] mif_cmd_rd_error,
    input logic                      mif_cmd_wr_error,
    input logic                      mif_cmd_fence_error,
    input logic                      mvp_cmd_error
);

  stream_sw_t [NUM_STREAMS-1:0] regs_stream_sw;

  logic [NUM_STREAMS-1:0] ctx_open;
  logic [NUM_STREAMS-1:0] ctx_closing;
  logic [NUM_STREAMS-1:0][RING_IDX_W-1:0] ctx_head;
  logic [NUM_STREAMS-1:0][SEQ_W-1:0] ctx_seq;
  logic [NUM_STREAMS-1:0][CPL_COUNT_W-1:0] ctx_cpl_count;

  logic regs_ctx_open_valid;
  logic regs_ctx_close_valid;
  logic regs_ctx_pop_valid;
  logic regs_ctx_cpl_rd_en;
  logic [STREAM_W-1:0] regs_ctx_stream;
  cpl_rec_t ctx_regs_cpl_rd_data;
  logic ctx_regs_cpl_valid;
  logic [STREAM_W-1:0] ctx_regs_cpl_stream;
  logic ctx_regs_cpl_error;

  logic regs_pic_eng_reset_valid;
  logic pic_eng_busy;
  logic pic_active_valid;
  logic [STREAM_W-1:0] pic_active_stream;
  logic pic_regs_dpb_rd_valid;
  logic regs_pic_dpb_rd_ready;
  logic [STREAM_W-1:0] pic_regs_dpb_rd_stream;
  logic [DPB_IDX_W-1:0] pic_regs_dpb_rd_index;
  logic [RING_BASE_W-1:0] regs_pic_dpb_rd_data;

  logic pic_ctx_cpl_valid;
  logic [STREAM_W-1:0] pic_ctx_cpl_stream;
  cpl_info_t pic_ctx_cpl_info;
  logic sched_ctx_abort_valid;
  logic ctx_sched_abort_ready;
  logic [STREAM_W-1:0] sched_ctx_abort_stream;
  logic [NUM_STREAMS-1:0] sched_ctx_busy;

  logic sched_fetch_pick_valid;
  logic fetch_sched_pick_ready;
  logic [STREAM_W-1:0] sched_fetch_pick_stream;
  logic [RING_IDX_W-1:0] sched_fetch_pick_entry;
  logic fetch_sched_pf_valid;
  logic [STREAM_W-1:0] fetch_sched_pf_stream;

  logic fetch_pic_next_valid;
  next_pic_t fetch_pic_next;
  logic pic_fetch_next_take;
  logic pic_fetch_next_drop;
  logic pic_fetch_hold;
  logic pic_fetch_discard;
  logic pic_fetch_cur_flush;
  logic pic_fetch_tbl_busy;
  logic pic_fetch_tbl_rd_en;
  logic [TBL_PTR_W-1:0] pic_fetch_tbl_rd_beat;
  logic [DATA_W-1:0] fetch_pic_tbl_rd_data;

  logic fetch_pic_slice_valid;
  slice_entry_t fetch_pic_slice;
  logic pic_fetch_slice_pop;
  logic pic_slice_clear;
  logic pic_slice_stage_en;
  logic pic_slice_offer_en;
  logic [ADDR_W-1:0] pic_slice_bs_addr;
  logic [ADDR_W-1:0] pic_slice_bs_end;
  logic [SLICE_NUM_W-1:0] pic_slice_last_num;
  logic slice_pic_axi_error;

  logic slice_ref_start_valid;
  logic [ADDR_W-1:0] slice_ref_start_addr;
  logic [SLOT_W-1:0] slice_ref_start_slot;
  logic slice_ref_start_weights;
  logic ref_slice_busy;
  logic ref_slice_done_valid;
  logic ref_slice_done_error;
  logic ref_fetch_want;
  logic [ADDR_W-1:0] ref_fetch_addr;
  logic [$clog2(MAX_BURST_BEATS+1)-1:0] ref_fetch_beats;
  logic fetch_ref_issue_valid;
  logic [$clog2(MAX_BURST_BEATS+1)-1:0] fetch_ref_issue_beats;
  logic fetch_ref_beat_valid;
  logic [DATA_W-1:0] fetch_ref_beat_data;
  logic fetch_ref_beat_error;

  // protection bits carry no meaning here
  logic unused_pprot;
  assign unused_pprot = ^pprot;

  hv_cmd_regs #(
      .AVC_BUILD(AVC_BUILD)
  ) u_regs (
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
      .pslverr(pslverr),
      .irq(irq),
      .regs_stream_sw(regs_stream_sw),
      .ctx_regs_open(ctx_open),
      .ctx_regs_closing(ctx_closing),
      .ctx_regs_head(ctx_head),
      .ctx_regs_cpl_count(ctx_cpl_count),
      .regs_ctx_open_valid(regs_ctx_open_valid),
      .regs_ctx_close_valid(regs_ctx_close_valid),
      .regs_ctx_pop_valid(regs_ctx_pop_valid),
      .regs_ctx_cpl_rd_en(regs_ctx_cpl_rd_en),
      .regs_ctx_stream(regs_ctx_stream),
      .ctx_regs_cpl_rd_data(ctx_regs_cpl_rd_data),
      .ctx_regs_cpl_valid(ctx_regs_cpl_valid),
      .ctx_regs_cpl_stream(ctx_regs_cpl_stream),
      .ctx_regs_cpl_error(ctx_regs_cpl_error),
      .regs_pic_eng_reset_valid(regs_pic_eng_reset_valid),
      .pic_regs_eng_busy(pic_eng_busy),
      .pic_regs_busy(pic_active_valid),
      .pic_regs_stream(pic_active_stream),
      .pic_regs_dpb_rd_valid(pic_regs_dpb_rd_valid),
      .regs_pic_dpb_rd_ready(regs_pic_dpb_rd_ready),
      .pic_regs_dpb_rd_stream(pic_regs_dpb_rd_stream),
      .pic_regs_dpb_rd_index(pic_regs_dpb_rd_index),
      .regs_pic_dpb_rd_data(regs_pic_dpb_rd_data)
  );

  hv_cmd_ctx u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .regs_stream_sw(regs_stream_sw),
      .regs_ctx_open_valid(regs_ctx_open_valid),
      .regs_ctx_close_valid(regs_ctx_close_valid),
      .regs_ctx_pop_valid(regs_ctx_pop_valid),
      .regs_ctx_cpl_rd_en(regs_ctx_cpl_rd_en),
      .regs_ctx_stream(regs_ctx_stream),
      .ctx_regs_cpl_rd_data(ctx_regs_cpl_rd_data),
      .pic_ctx_cpl_valid(pic_ctx_cpl_valid),
      .pic_ctx_cpl_stream(pic_ctx_cpl_stream),
      .pic_ctx_cpl_info(pic_ctx_cpl_info),
      .sched_ctx_abort_valid(sched_ctx_abort_valid),
      .ctx_sched_abort_ready(ctx_sched_abort_ready),
      .sched_ctx_abort_stream(sched_ctx_abort_stream),
      .sched_ctx_busy(sched_ctx_busy),
      .ctx_open(ctx_open),
      .ctx_closing(ctx_closing),
      .ctx_head(ctx_head),
      .ctx_seq(ctx_seq),
      .ctx_cpl_count(ctx_cpl_count),
      .ctx_regs_cpl_valid(ctx_regs_cpl_valid),
      .ctx_regs_cpl_stream(ctx_regs_cpl_stream),
      .ctx_regs_cpl_error(ctx_regs_cpl_error)
  );

  hv_cmd_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .regs_stream_sw(regs_stream_sw),
      .ctx_open(ctx_open),
      .ctx_closing(ctx_closing),
      .ctx_head(ctx_head),
      .ctx_cpl_count(ctx_cpl_count),
      .pic_sched_active_valid(pic_active_valid),
      .pic_sched_active_stream(pic_active_stream),
      .fetch_sched_pf_valid(fetch_sched_pf_valid),
      .fetch_sched_pf_stream(fetch_sched_pf_stream),
      .fetch_sched_pick_ready(fetch_sched_pick_ready),
      .sched_fetch_pick_valid(sched_fetch_pick_valid),
      .sched_fetch_pick_stream(sched_fetch_pick_stream),
      .sched_fetch_pick_entry(sched_fetch_pick_entry),
      .sched_ctx_abort_valid(sched_ctx_abort_valid),
      .ctx_sched_abort_ready(ctx_sched_abort_ready),
      .sched_ctx_abort_stream(sched_ctx_abort_stream),
      .sched_ctx_busy(sched_ctx_busy)
  );

  hv_cmd_fetch #(
      .MPEG2_EN(!AVC_BUILD)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .sched_fetch_pick_valid(sched_fetch_pick_valid),
      .fetch_sched_pick_ready(fetch_sched_pick_ready),
      .sched_fetch_pick_stream(sched_fetch_pick_stream),
      .sched_fetch_pick_entry(sched_fetch_pick_entry),
      .fetch_sched_pf_valid(fetch_sched_pf_valid),
      .fetch_sched_pf_stream(fetch_sched_pf_stream),
      .regs_stream_sw(regs_stream_sw),
      .ctx_closing(ctx_closing),
      .pic_fetch_hold(pic_fetch_hold),
      .pic_fetch_discard(pic_fetch_discard),
      .fetch_pic_next_valid(fetch_pic_next_valid),
      .fetch_pic_next(fetch_pic_next),
      .pic_fetch_next_take(pic_fetch_next_take),
      .pic_fetch_next_drop(pic_fetch_next_drop),
      .pic_fetch_tbl_busy(pic_fetch_tbl_busy),
      .pic_fetch_tbl_rd_en(pic_fetch_tbl_rd_en),
      .pic_fetch_tbl_rd_beat(pic_fetch_tbl_rd_beat),
      .fetch_pic_tbl_rd_data(fetch_pic_tbl_rd_data),
      .fetch_pic_slice_valid(fetch_pic_slice_valid),
      .fetch_pic_slice(fetch_pic_slice),
      .pic_fetch_slice_pop(pic_fetch_slice_pop),
      .pic_fetch_cur_flush(pic_fetch_cur_flush),
      .ref_fetch_want(ref_fetch_want),
      .ref_fetch_addr(ref_fetch_addr),
      .ref_fetch_beats(ref_fetch_beats),
      .fetch_ref_issue_valid(fetch_ref_issue_valid),
      .fetch_ref_issue_beats(fetch_ref_issue_beats),
      .fetch_ref_beat_valid(fetch_ref_beat_valid),
      .fetch_ref_beat_data(fetch_ref_beat_data),
      .fetch_ref_beat_error(fetch_ref_beat_error),
      .cmd_mif_rd_req_valid(cmd_mif_rd_req_valid),
      .mif_cmd_rd_req_ready(mif_cmd_rd_req_ready),
      .cmd_mif_rd_req(cmd_mif_rd_req),
      .mif_cmd_rd_rsp_valid(mif_cmd_rd_rsp_valid),
      .mif_cmd_rd_rsp(mif_cmd_rd_rsp)
  );

  hv_cmd_pic u_pic (
      .clk(clk),
      .rst_n(rst_n),
      .fetch_pic_next_valid(fetch_pic_next_valid),
      .fetch_pic_next(fetch_pic_next),
      .pic_fetch_next_take(pic_fetch_next_take),
      .pic_fetch_next_drop(pic_fetch_next_drop),
      .pic_fetch_hold(pic_fetch_hold),
      .pic_fetch_discard(pic_fetch_discard),
      .pic_fetch_cur_flush(pic_fetch_cur_flush),
      .pic_fetch_tbl_busy(pic_fetch_tbl_busy),
      .pic_fetch_tbl_rd_en(pic_fetch_tbl_rd_en),
      .pic_fetch_tbl_rd_beat(pic_fetch_tbl_rd_beat),
      .fetch_pic_tbl_rd_data(fetch_pic_tbl_rd_data),
      .regs_stream_sw(regs_stream_sw),
      .ctx_closing(ctx_closing),
      .ctx_seq(ctx_seq),
      .pic_regs_dpb_rd_valid(pic_regs_dpb_rd_valid),
      .regs_pic_dpb_rd_ready(regs_pic_dpb_rd_ready),
      .pic_regs_dpb_rd_stream(pic_regs_dpb_rd_stream),
      .pic_regs_dpb_rd_index(pic_regs_dpb_rd_index),
      .regs_pic_dpb_rd_data(regs_pic_dpb_rd_data),
      .regs_pic_eng_reset_valid(regs_pic_eng_reset_valid),
      .pic_eng_busy(pic_eng_busy),
      .pic_active_valid(pic_active_valid),
      .pic_active_stream(pic_active_stream),
      .pic_ctx_cpl_valid(pic_ctx_cpl_valid),
      .pic_ctx_cpl_stream(pic_ctx_cpl_stream),
      .pic_ctx_cpl_info(pic_ctx_cpl_info),
      .pic_slice_clear(pic_slice_clear),
      .pic_slice_stage_en(pic_slice_stage_en),
      .pic_slice_offer_en(pic_slice_offer_en),
      .pic_slice_bs_addr(pic_slice_bs_addr),
      .pic_slice_bs_end(pic_slice_bs_end),
      .pic_slice_last_num(pic_slice_last_num),
      .slice_pic_axi_error(slice_pic_axi_error),
      .cmd_pic_start(cmd_pic_start),
      .cmd_pic_cfg(cmd_pic_cfg),
      .cmd_fence_cfg(cmd_fence_cfg),
      .cmd_eng_clear(cmd_eng_clear),
      .cmd_mif_drain(cmd_mif_drain),
      .cmd_mcf_invalidate(cmd_mcf_invalidate),
      .cmd_mvp_poc(cmd_mvp_poc),
      .cmd_tbl_wr_valid(cmd_tbl_wr_valid),
      .cmd_tbl_wr(cmd_tbl_wr),
      .dbf_cmd_pic_done(dbf_cmd_pic_done),
      .vld_cmd_result_valid(vld_cmd_result_valid),
      .vld_cmd_result(vld_cmd_result),
      .bsf_cmd_idle(bsf_cmd_idle),
      .vld_cmd_idle(vld_cmd_idle),
      .itq_cmd_idle(itq_cmd_idle),
      .ipred_cmd_idle(ipred_cmd_idle),
      .dbf_cmd_idle(dbf_cmd_idle),
      .nbr_cmd_idle(nbr_cmd_idle),
      .mvp_cmd_idle(mvp_cmd_idle),
      .mcf_cmd_idle(mcf_cmd_idle),
      .interp_cmd_idle(interp_cmd_idle),
      .mif_cmd_idle(mif_cmd_idle),
      .mvp_cmd_error(mvp_cmd_error),
      .mif_cmd_rd_error(mif_cmd_rd_error),
      .mif_cmd_wr_error(mif_cmd_wr_error),
      .mif_cmd_fence_error(mif_cmd_fence_error)
  );

  hv_cmd_slice u_slice (
      .clk(clk),
      .rst_n(rst_n),
      .pic_slice_clear(pic_slice_clear),
      .pic_slice_stage_en(pic_slice_stage_en),
      .pic_slice_offer_en(pic_slice_offer_en),
      .pic_slice_bs_addr(pic_slice_bs_addr),
      .pic_slice_bs_end(pic_slice_bs_end),
      .pic_slice_last_num(pic_slice_last_num),
      .pic_slice_whole(cmd_pic_cfg.standard == STD_JPEG || cmd_pic_cfg.standard == STD_MPEG2),
      .slice_pic_axi_error(slice_pic_axi_error),
      .fetch_pic_slice_valid(fetch_pic_slice_valid),
      .fetch_pic_slice(fetch_pic_slice),
      .pic_fetch_slice_pop(pic_fetch_slice_pop),
      .cmd_vld_slice_valid(cmd_vld_slice_valid),
      .vld_cmd_slice_ready(vld_cmd_slice_ready),
      .cmd_vld_slice(cmd_vld_slice),
      .cmd_mvp_slice_valid(cmd_mvp_slice_valid),
      .cmd_mvp_slice(cmd_mvp_slice),
      .slice_ref_start_valid(slice_ref_start_valid),
      .slice_ref_start_addr(slice_ref_start_addr),
      .slice_ref_start_slot(slice_ref_start_slot),
      .slice_ref_start_weights(slice_ref_start_weights),
      .pic_slice_weighted_pred(cmd_pic_cfg.weighted_pred),
      .pic_slice_bipred_idc(cmd_pic_cfg.weighted_bipred_idc),
      .ref_slice_busy(ref_slice_busy),
      .ref_slice_done_valid(ref_slice_done_valid),
      .ref_slice_done_error(ref_slice_done_error),
      .vld_cmd_slot_free_valid(vld_cmd_slot_free_valid),
      .vld_cmd_slot_free(vld_cmd_slot_free),
      .dbf_cmd_slot_free_valid(dbf_cmd_slot_free_valid),
      .dbf_cmd_slot_free(dbf_cmd_slot_free)
  );

  hv_cmd_ref u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .slice_ref_start_valid(slice_ref_start_valid),
      .slice_ref_start_addr(slice_ref_start_addr),
      .slice_ref_start_slot(slice_ref_start_slot),
      .slice_ref_start_weights(slice_ref_start_weights),
      .slice_ref_clear(pic_slice_clear),
      .ref_slice_busy(ref_slice_busy),
      .ref_slice_done_valid(ref_slice_done_valid),
      .ref_slice_done_error(ref_slice_done_error),
      .ref_fetch_want(ref_fetch_want),
      .ref_fetch_addr(ref_fetch_addr),
      .ref_fetch_beats(ref_fetch_beats),
      .fetch_ref_issue_valid(fetch_ref_issue_valid),
      .fetch_ref_issue_beats(fetch_ref_issue_beats),
      .fetch_ref_beat_valid(fetch_ref_beat_valid),
      .fetch_ref_beat_data(fetch_ref_beat_data),
      .fetch_ref_beat_error(fetch_ref_beat_error),
      .cmd_ref_wr_valid(cmd_ref_wr_valid),
      .cmd_ref_wr(cmd_ref_wr)
  );

endmodule
