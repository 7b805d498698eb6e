module hv_top
  import hv_pkg::*;
#(
    parameter bit AVC_BUILD = 1'b0,
    localparam int unsigned AXI_DW = AVC_BUILD ? 64 : 128,
    localparam int unsigned AXI_SW = AXI_DW / 8
) (
    input  logic                clk,
    input  logic                rst_n,
    // apb4 slave
    input  logic [        15:0] paddr,
    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [        31:0] pwdata,
    input  logic [         3:0] pstrb,
    input  logic [         2:0] pprot,
    output logic [        31:0] prdata,
    output logic                pready,
    output logic                pslverr,
    // axi4 master
    output logic [AXI_ID_W-1:0] awid,
    output logic [  ADDR_W-1:0] awaddr,
    output logic [         7:0] awlen,
    output logic [         2:0] awsize,
    output logic [         1:0] awburst,
    output logic                awlock,
    output logic [         3:0] awcache,
    output logic [         2:0] awprot,
    output logic [         3:0] awqos,
    output logic                awvalid,
    input  logic                awready,
    output logic [  AXI_DW-1:0] wdata,
    output logic [  AXI_SW-1:0] wstrb,
    output logic                wlast,
    output logic                wvalid,
    input  logic                wready,
    input  logic [AXI_ID_W-1:0] bid,
    input  logic [         1:0] bresp,
    input  logic                bvalid,
    output logic                bready,
    output logic [AXI_ID_W-1:0] arid,
    output logic [  ADDR_W-1:0] araddr,
    output logic [         7:0] arlen,
    output logic [         2:0] arsize,
    output logic [         1:0] arburst,
    output logic                arlock,
    output logic [         3:0] arcache,
    output logic [         2:0] arprot,
    output logic [         3:0] arqos,
    output logic                arvalid,
    input  logic                arready,
    input  logic [AXI_ID_W-1:0] rid,
    input  logic [  AXI_DW-1:0] rdata,
    input  logic [         1:0] rresp,
    input  logic                rlast,
    input  logic                rvalid,
    output logic                rready,
    output logic                irq
);

  logic rst_sync_n;

  // picture control
  logic cmd_pic_start;
  pic_cfg_t cmd_pic_cfg;
  fence_cfg_t cmd_fence_cfg;
  logic cmd_eng_clear;
  logic cmd_mif_drain;
  logic cmd_mcf_invalidate;
  logic cmd_tbl_wr_valid;
  tbl_wr_t cmd_tbl_wr;
  logic signed [31:0] cmd_mvp_poc;
  logic cmd_ref_wr_valid;
  ref_tbl_wr_t cmd_ref_wr;

  // slices and results
  logic cmd_vld_slice_valid;
  logic vld_cmd_slice_ready;
  slice_cmd_t cmd_vld_slice;
  logic cmd_mvp_slice_valid;
  slice_cmd_t cmd_mvp_slice;
  logic vld_cmd_slot_free_valid;
  logic [SLOT_W-1:0] vld_cmd_slot_free;
  logic dbf_cmd_slot_free_valid;
  logic [SLOT_W-1:0] dbf_cmd_slot_free;
  logic vld_cmd_result_valid;
  parse_result_t vld_cmd_result;
  logic dbf_cmd_pic_done;

  // unit status
  logic bsf_cmd_idle;
  logic vld_cmd_idle;
  logic itq_cmd_idle;
  logic ipred_cmd_idle;
  logic dbf_cmd_idle;
  logic nbr_cmd_idle;
  logic mvp_cmd_idle;
  logic mcf_cmd_idle;
  logic interp_cmd_idle;
  logic mif_cmd_idle;
  logic mvp_cmd_error;
  logic [NUM_RD_CLIENTS-1:0] mif_cmd_rd_error;
  logic mif_cmd_wr_error;
  logic mif_cmd_fence_error;
  logic mcf_cmd_dpb_error;
  logic cmd_fence_error;

  // a reference read of an unassigned buffer is suppressed like a write outside the buffers
  assign cmd_fence_error = mif_cmd_fence_error || mcf_cmd_dpb_error;

  // memory clients
  logic [NUM_RD_CLIENTS-1:0] cli_mif_rd_req_valid;
  logic [NUM_RD_CLIENTS-1:0] mif_cli_rd_req_ready;
  mem_req_t [NUM_RD_CLIENTS-1:0] cli_mif_rd_req;
  logic [NUM_RD_CLIENTS-1:0] mif_cli_rd_rsp_valid;
  mem_rdata_t [NUM_RD_CLIENTS-1:0] mif_cli_rd_rsp;
  logic [NUM_WR_CLIENTS-1:0] cli_mif_wr_req_valid;
  logic [NUM_WR_CLIENTS-1:0] mif_cli_wr_req_ready;
  mem_req_t [NUM_WR_CLIENTS-1:0] cli_mif_wr_req;
  logic [NUM_WR_CLIENTS-1:0] cli_mif_wr_data_valid;
  logic [NUM_WR_CLIENTS-1:0] mif_cli_wr_data_ready;
  mem_wdata_t [NUM_WR_CLIENTS-1:0] cli_mif_wr_data;
  logic [NUM_WR_CLIENTS-1:0] mif_cli_wr_rsp_valid;
  logic [NUM_WR_CLIENTS-1:0] mif_cli_wr_rsp_error;

  // parse stage links
  logic vld_bsf_start_valid;
  logic bsf_vld_start_ready;
  bsf_start_t vld_bsf_start;
  bsf_win_t bsf_vld_win;
  logic [WIN_OFFSET_W-1:0] vld_bsf_offset;

  // marker search of JPEG pictures
  logic bsf_vld_found_valid;
  hv_bsf_pkg::bsf_found_t bsf_vld_found;
  logic vld_bsf_search_valid;
  hv_bsf_pkg::bsf_search_t vld_bsf_search;

  // pipeline links
  logic vld_itq_coef_valid;
  logic itq_vld_coef_ready;
  coef_blk_t vld_itq_coef;
  logic vld_mb_valid;
  logic vld_mb_ready;
  mb_syn_t vld_mb;
  logic vld_itq_mb_valid;
  logic itq_vld_mb_ready;
  logic vld_mvp_mb_valid;
  logic mvp_vld_mb_ready;
  logic [1:0] vld_mb_taken_q;
  logic itq_ipred_res_valid;
  logic ipred_itq_res_ready;
  res_blk_t itq_ipred_res;
  logic itq_ipred_mb_valid;
  logic ipred_itq_mb_ready;
  mb_res_t itq_ipred_mb;

  // inter links
  logic mvp_interp_cmd_valid;
  logic interp_mvp_cmd_ready;
  pred_cmd_t mvp_interp_cmd;
  logic mvp_mcf_fetch_valid;
  logic mcf_mvp_fetch_ready;
  fetch_cmd_t mvp_mcf_fetch;
  logic mcf_interp_row_valid;
  logic interp_mcf_row_ready;
  ref_row_t mcf_interp_row;
  logic interp_ipred_pred_valid;
  logic ipred_interp_pred_ready;
  pix_blk_t interp_ipred_pred;
  logic mvp_ipred_mot_valid;
  logic ipred_mvp_mot_ready;
  mb_motion_t mvp_ipred_mot;
  // the traffic counters are read by unit tests only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] mcf_bytes_read;
  logic [31:0] mcf_bursts;
  /* verilator lint_on UNUSEDSIGNAL */

  // motion context links
  logic mvp_nbr_mot_wr_valid;
  logic nbr_mvp_mot_wr_ready;
  nbr_mot_t mvp_nbr_mot_wr;
  logic nbr_mvp_mot_up_valid;
  logic mvp_nbr_mot_up_ready;
  nbr_mot_up_t nbr_mvp_mot_up;
  logic mvp_nbr_store_valid;
  logic nbr_mvp_store_ready;
  mot_store_t mvp_nbr_store;
  logic nbr_mvp_col_valid;
  logic mvp_nbr_col_ready;
  mot_store_t nbr_mvp_col;
  logic ipred_dbf_pix_valid;
  logic dbf_ipred_pix_ready;
  pix_blk_t ipred_dbf_pix;
  logic ipred_dbf_mb_valid;
  logic dbf_ipred_mb_ready;
  mb_rec_t ipred_dbf_mb;

  // upper-row context links
  logic vld_nbr_syn_wr_valid;
  logic nbr_vld_syn_wr_ready;
  nbr_syn_t vld_nbr_syn_wr;
  logic nbr_vld_syn_up_valid;
  logic vld_nbr_syn_up_ready;
  nbr_syn_up_t nbr_vld_syn_up;
  logic ipred_nbr_unf_wr_valid;
  logic nbr_ipred_unf_wr_ready;
  nbr_unf_t ipred_nbr_unf_wr;
  logic nbr_ipred_unf_up_valid;
  logic ipred_nbr_unf_up_ready;
  nbr_unf_up_t nbr_ipred_unf_up;
  logic dbf_nbr_flt_wr_valid;
  logic nbr_dbf_flt_wr_ready;
  nbr_flt_t dbf_nbr_flt_wr;
  logic nbr_dbf_flt_up_valid;
  logic dbf_nbr_flt_up_ready;
  nbr_flt_up_t nbr_dbf_flt_up;

  hv_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_async(rst_n),
      .rst_n_sync(rst_sync_n)
  );

  hv_cmd #(
      .AVC_BUILD(AVC_BUILD)
  ) u_cmd (
      .clk(clk),
      .rst_n(rst_sync_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .cmd_mif_rd_req_valid(cli_mif_rd_req_valid[RD_CMD]),
      .mif_cmd_rd_req_ready(mif_cli_rd_req_ready[RD_CMD]),
      .cmd_mif_rd_req(cli_mif_rd_req[RD_CMD]),
      .mif_cmd_rd_rsp_valid(mif_cli_rd_rsp_valid[RD_CMD]),
      .mif_cmd_rd_rsp(mif_cli_rd_rsp[RD_CMD]),
      .cmd_pic_start(cmd_pic_start),
      .cmd_pic_cfg(cmd_pic_cfg),
      .cmd_fence_cfg(cmd_fence_cfg),
      .cmd_eng_clear(cmd_eng_clear),
      .cmd_mif_drain(cmd_mif_drain),
      .cmd_mcf_invalidate(cmd_mcf_invalidate),
      .cmd_mvp_poc(cmd_mvp_poc),
      .cmd_tbl_wr_valid(cmd_tbl_wr_valid),
      .cmd_tbl_wr(cmd_tbl_wr),
      .cmd_vld_slice_valid(cmd_vld_slice_valid),
      .vld_cmd_slice_ready(vld_cmd_slice_ready),
      .cmd_vld_slice(cmd_vld_slice),
      .cmd_mvp_slice_valid(cmd_mvp_slice_valid),
      .cmd_mvp_slice(cmd_mvp_slice),
      .cmd_ref_wr_valid(cmd_ref_wr_valid),
      .cmd_ref_wr(cmd_ref_wr),
      .vld_cmd_slot_free_valid(vld_cmd_slot_free_valid),
      .vld_cmd_slot_free(vld_cmd_slot_free),
      .dbf_cmd_slot_free_valid(dbf_cmd_slot_free_valid),
      .dbf_cmd_slot_free(dbf_cmd_slot_free),
      .vld_cmd_result_valid(vld_cmd_result_valid),
      .vld_cmd_result(vld_cmd_result),
      .dbf_cmd_pic_done(dbf_cmd_pic_done),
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
      .mif_cmd_rd_error(mif_cmd_rd_error),
      .mif_cmd_wr_error(mif_cmd_wr_error),
      .mif_cmd_fence_error(cmd_fence_error),
      .mvp_cmd_error(mvp_cmd_error)
  );

  hv_mif #(
      .AXI_DW(AXI_DW)
  ) u_mif (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cmd_mif_drain(cmd_mif_drain),
      .cmd_fence_cfg(cmd_fence_cfg),
      .cli_mif_rd_req_valid(cli_mif_rd_req_valid),
      .mif_cli_rd_req_ready(mif_cli_rd_req_ready),
      .cli_mif_rd_req(cli_mif_rd_req),
      .mif_cli_rd_rsp_valid(mif_cli_rd_rsp_valid),
      .mif_cli_rd_rsp(mif_cli_rd_rsp),
      .cli_mif_wr_req_valid(cli_mif_wr_req_valid),
      .mif_cli_wr_req_ready(mif_cli_wr_req_ready),
      .cli_mif_wr_req(cli_mif_wr_req),
      .cli_mif_wr_data_valid(cli_mif_wr_data_valid),
      .mif_cli_wr_data_ready(mif_cli_wr_data_ready),
      .cli_mif_wr_data(cli_mif_wr_data),
      .mif_cli_wr_rsp_valid(mif_cli_wr_rsp_valid),
      .mif_cli_wr_rsp_error(mif_cli_wr_rsp_error),
      .mif_cmd_rd_error(mif_cmd_rd_error),
      .mif_cmd_wr_error(mif_cmd_wr_error),
      .mif_cmd_fence_error(mif_cmd_fence_error),
      .mif_cmd_idle(mif_cmd_idle),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awlock(awlock),
      .awcache(awcache),
      .awprot(awprot),
      .awqos(awqos),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arlock(arlock),
      .arcache(arcache),
      .arprot(arprot),
      .arqos(arqos),
      .arvalid(arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(rready)
  );

  hv_bsf u_bsf (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cmd_pic_start(cmd_pic_start),
      .cmd_pic_cfg(cmd_pic_cfg),
      .cmd_eng_clear(cmd_eng_clear),
      .bsf_cmd_idle(bsf_cmd_idle),
      .vld_bsf_start_valid(vld_bsf_start_valid),
      .bsf_vld_start_ready(bsf_vld_start_ready),
      .vld_bsf_start(vld_bsf_start),
      .bsf_vld_win(bsf_vld_win),
      .vld_bsf_offset(vld_bsf_offset),
      .vld_bsf_search_valid(vld_bsf_search_valid),
      .vld_bsf_search(vld_bsf_search),
      .bsf_vld_found_valid(bsf_vld_found_valid),
      .bsf_vld_found(bsf_vld_found),
      .bsf_mif_rd_req_valid(cli_mif_rd_req_valid[RD_BSF]),
      .mif_bsf_rd_req_ready(mif_cli_rd_req_ready[RD_BSF]),
      .bsf_mif_rd_req(cli_mif_rd_req[RD_BSF]),
      .mif_bsf_rd_rsp_valid(mif_cli_rd_rsp_valid[RD_BSF]),
      .mif_bsf_rd_rsp(mif_cli_rd_rsp[RD_BSF])
  );

  hv_vld #(
      .MPEG2_EN(!AVC_BUILD)
  ) u_vld (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cmd_pic_start(cmd_pic_start),
      .cmd_pic_cfg(cmd_pic_cfg),
      .cmd_eng_clear(cmd_eng_clear),
      .vld_cmd_idle(vld_cmd_idle),
      .vld_bsf_start_valid(vld_bsf_start_valid),
      .bsf_vld_start_ready(bsf_vld_start_ready),
      .vld_bsf_start(vld_bsf_start),
      .bsf_vld_win(bsf_vld_win),
      .vld_bsf_offset(vld_bsf_offset),
      .vld_bsf_search_valid(vld_bsf_search_valid),
      .vld_bsf_search(vld_bsf_search),
      .bsf_vld_found_valid(bsf_vld_found_valid),
      .bsf_vld_found(bsf_vld_found),
      .cmd_vld_slice_valid(cmd_vld_slice_valid),
      .vld_cmd_slice_ready(vld_cmd_slice_ready),
      .cmd_vld_slice(cmd_vld_slice),
      .cfg_vld_inter_enable(1'b1),
      .cmd_vld_ref_wr_valid(cmd_ref_wr_valid),
      .cmd_vld_ref_wr(cmd_ref_wr),
      .cmd_tbl_wr_valid(cmd_tbl_wr_valid),
      .cmd_tbl_wr(cmd_tbl_wr),
      .vld_cmd_slot_free_valid(vld_cmd_slot_free_valid),
      .vld_cmd_slot_free(vld_cmd_slot_free),
      .vld_cmd_result_valid(vld_cmd_result_valid),
      .vld_cmd_result(vld_cmd_result),
      .vld_itq_coef_valid(vld_itq_coef_valid),
      .itq_vld_coef_ready(itq_vld_coef_ready),
      .vld_itq_coef(vld_itq_coef),
      .vld_itq_mb_valid(vld_mb_valid),
      .itq_vld_mb_ready(vld_mb_ready),
      .vld_itq_mb(vld_mb),
      .vld_nbr_syn_wr_valid(vld_nbr_syn_wr_valid),
      .nbr_vld_syn_wr_ready(nbr_vld_syn_wr_ready),
      .vld_nbr_syn_wr(vld_nbr_syn_wr),
      .nbr_vld_syn_up_valid(nbr_vld_syn_up_valid),
      .vld_nbr_syn_up_ready(vld_nbr_syn_up_ready),
      .nbr_vld_syn_up(nbr_vld_syn_up)
  );

  // macroblock records go to hv_itq and hv_mvp, each taking a record once
  assign vld_itq_mb_valid = vld_mb_valid && !vld_mb_taken_q[0];
  assign vld_mvp_mb_valid = vld_mb_valid && !vld_mb_taken_q[1];
  assign vld_mb_ready = (vld_mb_taken_q[0] || itq_vld_mb_ready) &&
      (vld_mb_taken_q[1] || mvp_vld_mb_ready);

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      vld_mb_taken_q <= '0;
    end else if (cmd_eng_clear || (vld_mb_valid && vld_mb_ready)) begin
      vld_mb_taken_q <= '0;
    end else begin
      if (vld_itq_mb_valid && itq_vld_mb_ready) vld_mb_taken_q[0] <= 1'b1;
      if (vld_mvp_mb_valid && mvp_vld_mb_ready) vld_mb_taken_q[1] <= 1'b1;
    end
  end

  hv_itq #(
      .MPEG2_EN(!AVC_BUILD)
  ) u_itq (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cmd_pic_start(cmd_pic_start),
      .cmd_pic_cfg(cmd_pic_cfg),
      .cmd_eng_clear(cmd_eng_clear),
      .itq_cmd_idle(itq_cmd_idle),
      .cmd_tbl_wr_valid(cmd_tbl_wr_valid),
      .cmd_tbl_wr(cmd_tbl_wr),
      .vld_itq_coef_valid(vld_itq_coef_valid),
      .itq_vld_coef_ready(itq_vld_coef_ready),
      .vld_itq_coef(vld_itq_coef),
      .vld_itq_mb_valid(vld_itq_mb_valid),
      .itq_vld_mb_ready(itq_vld_mb_ready),
      .vld_itq_mb(vld_mb),
      .itq_ipred_res_valid(itq_ipred_res_valid),
      .ipred_itq_res_ready(ipred_itq_res_ready),
      .itq_ipred_res(itq_ipred_res),
      .itq_ipred_mb_valid(itq_ipred_mb_valid),
      .ipred_itq_mb_ready(ipred_itq_mb_ready),
      .itq_ipred_mb(itq_ipred_mb)
  );

  hv_mvp #(
      .MPEG2_EN(!AVC_BUILD)
  ) u_mvp (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cmd_pic_start(cmd_pic_start),
      .cmd_pic_cfg(cmd_pic_cfg),
      .cmd_mvp_poc(cmd_mvp_poc),
      .cmd_eng_clear(cmd_eng_clear),
      .mvp_cmd_idle(mvp_cmd_idle),
      .mvp_cmd_error(mvp_cmd_error),
      .cmd_mvp_slice_valid(cmd_mvp_slice_valid),
      .cmd_mvp_slice(cmd_mvp_slice),
      .cmd_mvp_ref_wr_valid(cmd_ref_wr_valid),
      .cmd_mvp_ref_wr(cmd_ref_wr),
      .vld_mvp_mb_valid(vld_mvp_mb_valid),
      .mvp_vld_mb_ready(mvp_vld_mb_ready),
      .vld_mvp_mb(vld_mb),
      .nbr_mvp_mot_up_valid(nbr_mvp_mot_up_valid),
      .mvp_nbr_mot_up_ready(mvp_nbr_mot_up_ready),
      .nbr_mvp_mot_up(nbr_mvp_mot_up),
      .nbr_mvp_col_valid(nbr_mvp_col_valid),
      .mvp_nbr_col_ready(mvp_nbr_col_ready),
      .nbr_mvp_col(nbr_mvp_col),
      .mvp_nbr_mot_wr_valid(mvp_nbr_mot_wr_valid),
      .nbr_mvp_mot_wr_ready(nbr_mvp_mot_wr_ready),
      .mvp_nbr_mot_wr(mvp_nbr_mot_wr),
      .mvp_nbr_store_valid(mvp_nbr_store_valid),
      .nbr_mvp_store_ready(nbr_mvp_store_ready),
      .mvp_nbr_store(mvp_nbr_store),
      .mvp_ipred_motion_valid(mvp_ipred_mot_valid),
      .ipred_mvp_motion_ready(ipred_mvp_mot_ready),
      .mvp_ipred_motion(mvp_ipred_mot),
      .mvp_interp_cmd_valid(mvp_interp_cmd_valid),
      .interp_mvp_cmd_ready(interp_mvp_cmd_ready),
      .mvp_interp_cmd(mvp_interp_cmd),
      .mvp_mcf_fetch_valid(mvp_mcf_fetch_valid),
      .mcf_mvp_fetch_ready(mcf_mvp_fetch_ready),
      .mvp_mcf_fetch(mvp_mcf_fetch)
  );

  hv_mcf u_mcf (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cmd_pic_start(cmd_pic_start),
      .cmd_pic_cfg(cmd_pic_cfg),
      .cmd_fence_cfg(cmd_fence_cfg),
      .cmd_eng_clear(cmd_eng_clear),
      .cmd_mcf_invalidate(cmd_mcf_invalidate),
      .mcf_cmd_idle(mcf_cmd_idle),
      .mcf_cmd_dpb_error(mcf_cmd_dpb_error),
      .mvp_mcf_fetch_valid(mvp_mcf_fetch_valid),
      .mcf_mvp_fetch_ready(mcf_mvp_fetch_ready),
      .mvp_mcf_fetch(mvp_mcf_fetch),
      .mcf_interp_row_valid(mcf_interp_row_valid),
      .interp_mcf_row_ready(interp_mcf_row_ready),
      .mcf_interp_row(mcf_interp_row),
      .mcf_mif_rd_req_valid(cli_mif_rd_req_valid[RD_MCF]),
      .mif_mcf_rd_req_ready(mif_cli_rd_req_ready[RD_MCF]),
      .mcf_mif_rd_req(cli_mif_rd_req[RD_MCF]),
      .mif_mcf_rd_rsp_valid(mif_cli_rd_rsp_valid[RD_MCF]),
      .mif_mcf_rd_rsp(mif_cli_rd_rsp[RD_MCF]),
      .mcf_bytes_read(mcf_bytes_read),
      .mcf_bursts(mcf_bursts)
  );

  hv_interp u_interp (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cmd_pic_start(cmd_pic_start),
      .cmd_pic_cfg(cmd_pic_cfg),
      .cmd_eng_clear(cmd_eng_clear),
      .interp_cmd_idle(interp_cmd_idle),
      .mvp_interp_cmd_valid(mvp_interp_cmd_valid),
      .interp_mvp_cmd_ready(interp_mvp_cmd_ready),
      .mvp_interp_cmd(mvp_interp_cmd),
      .mcf_interp_row_valid(mcf_interp_row_valid),
      .interp_mcf_row_ready(interp_mcf_row_ready),
      .mcf_interp_row(mcf_interp_row),
      .interp_ipred_pix_valid(interp_ipred_pred_valid),
      .ipred_interp_pix_ready(ipred_interp_pred_ready),
      .interp_ipred_pix(interp_ipred_pred)
  );

  hv_ipred #(
      .INTER_EN(1'b1),
      .MPEG2_EN(!AVC_BUILD)
  ) u_ipred (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cmd_pic_start(cmd_pic_start),
      .cmd_pic_cfg(cmd_pic_cfg),
      .cmd_eng_clear(cmd_eng_clear),
      .ipred_cmd_idle(ipred_cmd_idle),
      .itq_ipred_res_valid(itq_ipred_res_valid),
      .ipred_itq_res_ready(ipred_itq_res_ready),
      .itq_ipred_res(itq_ipred_res),
      .itq_ipred_mb_valid(itq_ipred_mb_valid),
      .ipred_itq_mb_ready(ipred_itq_mb_ready),
      .itq_ipred_mb(itq_ipred_mb),
      .interp_ipred_pred_valid(interp_ipred_pred_valid),
      .ipred_interp_pred_ready(ipred_interp_pred_ready),
      .interp_ipred_pred(interp_ipred_pred),
      .mvp_ipred_mot_valid(mvp_ipred_mot_valid),
      .ipred_mvp_mot_ready(ipred_mvp_mot_ready),
      .mvp_ipred_mot(mvp_ipred_mot),
      .ipred_nbr_unf_wr_valid(ipred_nbr_unf_wr_valid),
      .nbr_ipred_unf_wr_ready(nbr_ipred_unf_wr_ready),
      .ipred_nbr_unf_wr(ipred_nbr_unf_wr),
      .nbr_ipred_unf_up_valid(nbr_ipred_unf_up_valid),
      .ipred_nbr_unf_up_ready(ipred_nbr_unf_up_ready),
      .nbr_ipred_unf_up(nbr_ipred_unf_up),
      .ipred_dbf_pix_valid(ipred_dbf_pix_valid),
      .dbf_ipred_pix_ready(dbf_ipred_pix_ready),
      .ipred_dbf_pix(ipred_dbf_pix),
      .ipred_dbf_mb_valid(ipred_dbf_mb_valid),
      .dbf_ipred_mb_ready(dbf_ipred_mb_ready),
      .ipred_dbf_mb(ipred_dbf_mb)
  );

  hv_dbf u_dbf (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cmd_pic_start(cmd_pic_start),
      .cmd_pic_cfg(cmd_pic_cfg),
      .cmd_eng_clear(cmd_eng_clear),
      .dbf_cmd_idle(dbf_cmd_idle),
      .ipred_dbf_pix_valid(ipred_dbf_pix_valid),
      .dbf_ipred_pix_ready(dbf_ipred_pix_ready),
      .ipred_dbf_pix(ipred_dbf_pix),
      .ipred_dbf_mb_valid(ipred_dbf_mb_valid),
      .dbf_ipred_mb_ready(dbf_ipred_mb_ready),
      .ipred_dbf_mb(ipred_dbf_mb),
      .dbf_nbr_flt_wr_valid(dbf_nbr_flt_wr_valid),
      .nbr_dbf_flt_wr_ready(nbr_dbf_flt_wr_ready),
      .dbf_nbr_flt_wr(dbf_nbr_flt_wr),
      .nbr_dbf_flt_up_valid(nbr_dbf_flt_up_valid),
      .dbf_nbr_flt_up_ready(dbf_nbr_flt_up_ready),
      .nbr_dbf_flt_up(nbr_dbf_flt_up),
      .dbf_cmd_slot_free_valid(dbf_cmd_slot_free_valid),
      .dbf_cmd_slot_free(dbf_cmd_slot_free),
      .dbf_cmd_pic_done(dbf_cmd_pic_done),
      .dbf_mif_wr_req_valid(cli_mif_wr_req_valid[WR_OUT]),
      .mif_dbf_wr_req_ready(mif_cli_wr_req_ready[WR_OUT]),
      .dbf_mif_wr_req(cli_mif_wr_req[WR_OUT]),
      .dbf_mif_wr_data_valid(cli_mif_wr_data_valid[WR_OUT]),
      .mif_dbf_wr_data_ready(mif_cli_wr_data_ready[WR_OUT]),
      .dbf_mif_wr_data(cli_mif_wr_data[WR_OUT]),
      .mif_dbf_wr_rsp_valid(mif_cli_wr_rsp_valid[WR_OUT]),
      .mif_dbf_wr_rsp_error(mif_cli_wr_rsp_error[WR_OUT])
  );

  hv_nbr u_nbr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cmd_pic_start(cmd_pic_start),
      .cmd_pic_cfg(cmd_pic_cfg),
      .cmd_fence_cfg(cmd_fence_cfg),
      .cmd_eng_clear(cmd_eng_clear),
      .nbr_cmd_idle(nbr_cmd_idle),
      .vld_nbr_syn_wr_valid(vld_nbr_syn_wr_valid),
      .nbr_vld_syn_wr_ready(nbr_vld_syn_wr_ready),
      .vld_nbr_syn_wr(vld_nbr_syn_wr),
      .nbr_vld_syn_up_valid(nbr_vld_syn_up_valid),
      .vld_nbr_syn_up_ready(vld_nbr_syn_up_ready),
      .nbr_vld_syn_up(nbr_vld_syn_up),
      .ipred_nbr_unf_wr_valid(ipred_nbr_unf_wr_valid),
      .nbr_ipred_unf_wr_ready(nbr_ipred_unf_wr_ready),
      .ipred_nbr_unf_wr(ipred_nbr_unf_wr),
      .nbr_ipred_unf_up_valid(nbr_ipred_unf_up_valid),
      .ipred_nbr_unf_up_ready(ipred_nbr_unf_up_ready),
      .nbr_ipred_unf_up(nbr_ipred_unf_up),
      .dbf_nbr_flt_wr_valid(dbf_nbr_flt_wr_valid),
      .nbr_dbf_flt_wr_ready(nbr_dbf_flt_wr_ready),
      .dbf_nbr_flt_wr(dbf_nbr_flt_wr),
      .nbr_dbf_flt_up_valid(nbr_dbf_flt_up_valid),
      .dbf_nbr_flt_up_ready(dbf_nbr_flt_up_ready),
      .nbr_dbf_flt_up(nbr_dbf_flt_up),
      .mvp_nbr_mot_wr_valid(mvp_nbr_mot_wr_valid),
      .nbr_mvp_mot_wr_ready(nbr_mvp_mot_wr_ready),
      .mvp_nbr_mot_wr(mvp_nbr_mot_wr),
      .nbr_mvp_mot_up_valid(nbr_mvp_mot_up_valid),
      .mvp_nbr_mot_up_ready(mvp_nbr_mot_up_ready),
      .nbr_mvp_mot_up(nbr_mvp_mot_up),
      .mvp_nbr_store_valid(mvp_nbr_store_valid),
      .nbr_mvp_store_ready(nbr_mvp_store_ready),
      .mvp_nbr_store(mvp_nbr_store),
      .nbr_mvp_col_valid(nbr_mvp_col_valid),
      .mvp_nbr_col_ready(mvp_nbr_col_ready),
      .nbr_mvp_col(nbr_mvp_col),
      .nbr_mif_rd_req_valid(cli_mif_rd_req_valid[RD_NBR]),
      .mif_nbr_rd_req_ready(mif_cli_rd_req_ready[RD_NBR]),
      .nbr_mif_rd_req(cli_mif_rd_req[RD_NBR]),
      .mif_nbr_rd_rsp_valid(mif_cli_rd_rsp_valid[RD_NBR]),
      .mif_nbr_rd_rsp(mif_cli_rd_rsp[RD_NBR]),
      .nbr_mif_wr_req_valid(cli_mif_wr_req_valid[WR_NBR]),
      .mif_nbr_wr_req_ready(mif_cli_wr_req_ready[WR_NBR]),
      .nbr_mif_wr_req(cli_mif_wr_req[WR_NBR]),
      .nbr_mif_wr_data_valid(cli_mif_wr_data_valid[WR_NBR]),
      .mif_nbr_wr_data_ready(mif_cli_wr_data_ready[WR_NBR]),
      .nbr_mif_wr_data(cli_mif_wr_data[WR_NBR]),
      .mif_nbr_wr_rsp_valid(mif_cli_wr_rsp_valid[WR_NBR]),
      .mif_nbr_wr_rsp_error(mif_cli_wr_rsp_error[WR_NBR]),
      .nbr_mif_col_rd_req_valid(cli_mif_rd_req_valid[RD_COL]),
      .mif_nbr_col_rd_req_ready(mif_cli_rd_req_ready[RD_COL]),
      .nbr_mif_col_rd_req(cli_mif_rd_req[RD_COL]),
      .mif_nbr_col_rd_rsp_valid(mif_cli_rd_rsp_valid[RD_COL]),
      .mif_nbr_col_rd_rsp(mif_cli_rd_rsp[RD_COL]),
      .nbr_mif_mot_wr_req_valid(cli_mif_wr_req_valid[WR_MOT]),
      .mif_nbr_mot_wr_req_ready(mif_cli_wr_req_ready[WR_MOT]),
      .nbr_mif_mot_wr_req(cli_mif_wr_req[WR_MOT]),
      .nbr_mif_mot_wr_data_valid(cli_mif_wr_data_valid[WR_MOT]),
      .mif_nbr_mot_wr_data_ready(mif_cli_wr_data_ready[WR_MOT]),
      .nbr_mif_mot_wr_data(cli_mif_wr_data[WR_MOT]),
      .mif_nbr_mot_wr_rsp_valid(mif_cli_wr_rsp_valid[WR_MOT]),
      .mif_nbr_mot_wr_rsp_error(mif_cli_wr_rsp_error[WR_MOT])
  );

endmodule
