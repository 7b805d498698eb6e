module hv_nbr_tb
  import hv_pkg::*;
#(
    parameter  int unsigned AXI_DW = 128,
    localparam int unsigned AXI_SW = AXI_DW / 8
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          pic_start,
    input  logic                          jpeg,
    input  logic                          mpeg2,
    input  logic       [    MB_DIM_W-1:0] width_mbs,
    input  logic       [    MB_DIM_W-1:0] height_mbs,
    input  logic       [   MB_ADDR_W-1:0] pic_mbs,
    input  logic                          mbaff,
    input  logic       [             1:0] structure,
    input  logic                          interlaced,
    input  logic                          col_bottom,
    input  logic       [      ADDR_W-1:0] scratch,
    input  logic       [      ADDR_W-1:0] motion,
    input  logic       [      ADDR_W-1:0] fence_base,
    input  logic       [      ADDR_W-1:0] fence_size,
    input  logic                          is_reference,
    input  logic                          col_valid,
    input  logic       [   DPB_IDX_W-1:0] col_dpb,
    input  logic       [      ADDR_W-1:0] col_dpb_base,
    input  logic                          eng_clear,
    input  logic                          drain,
    output logic                          nbr_idle,
    output logic                          mif_idle,
    output logic                          fence_error,
    output logic                          col_rd_error,
    input  logic                          syn_wr_valid,
    output logic                          syn_wr_ready,
    input  logic       [NBR_SYN_BITS-1:0] syn_wr,
    output logic                          syn_up_valid,
    input  logic                          syn_up_ready,
    output logic       [             1:0] syn_up_avail,
    output logic       [NBR_SYN_BITS-1:0] syn_up_above,
    output logic       [NBR_SYN_BITS-1:0] syn_up_right,
    input  logic                          unf_wr_valid,
    output logic                          unf_wr_ready,
    input  logic       [NBR_UNF_BITS-1:0] unf_wr,
    output logic                          unf_up_valid,
    input  logic                          unf_up_ready,
    output logic       [             1:0] unf_up_avail,
    output logic       [NBR_UNF_BITS-1:0] unf_up_above,
    output logic       [NBR_UNF_BITS-1:0] unf_up_right,
    input  logic                          flt_wr_valid,
    output logic                          flt_wr_ready,
    input  logic       [NBR_FLT_BITS-1:0] flt_wr,
    output logic                          flt_up_valid,
    input  logic                          flt_up_ready,
    output logic                          flt_up_avail,
    output logic       [NBR_FLT_BITS-1:0] flt_up_above,
    output logic       [NBR_FLT_BITS-1:0] flt_up_above_top,
    input  logic                          mot_wr_valid,
    output logic                          mot_wr_ready,
    input  logic       [NBR_MOT_BITS-1:0] mot_wr,
    output logic                          mot_up_valid,
    input  logic                          mot_up_ready,
    output logic       [             2:0] mot_up_avail,
    output logic       [NBR_MOT_BITS-1:0] mot_up_above,
    output logic       [NBR_MOT_BITS-1:0] mot_up_right,
    output logic       [NBR_MOT_BITS-1:0] mot_up_left,
    output logic       [NBR_MOT_BITS-1:0] mot_up_above_top,
    output logic       [NBR_MOT_BITS-1:0] mot_up_right_top,
    output logic       [NBR_MOT_BITS-1:0] mot_up_left_top,
    input  logic                          store_valid,
    output logic                          store_ready,
    input  mot_store_t                    store,
    output logic                          col_out_valid,
    input  logic                          col_out_ready,
    output mot_store_t                    col_out,
    output logic       [    AXI_ID_W-1:0] awid,
    output logic       [      ADDR_W-1:0] awaddr,
    output logic       [       LEN_W-1:0] awlen,
    output logic       [             2:0] awsize,
    output logic       [             1:0] awburst,
    output logic                          awlock,
    output logic       [             3:0] awcache,
    output logic       [             2:0] awprot,
    output logic       [             3:0] awqos,
    output logic                          awvalid,
    input  logic                          awready,
    output logic       [      AXI_DW-1:0] wdata,
    output logic       [      AXI_SW-1:0] wstrb,
    output logic                          wlast,
    output logic                          wvalid,
    input  logic                          wready,
    input  logic       [    AXI_ID_W-1:0] bid,
    input  logic       [             1:0] bresp,
    input  logic                          bvalid,
    output logic                          bready,
    output logic       [    AXI_ID_W-1:0] arid,
    output logic       [      ADDR_W-1:0] araddr,
    output logic       [       LEN_W-1:0] arlen,
    output logic       [             2:0] arsize,
    output logic       [             1:0] arburst,
    output logic                          arlock,
    output logic       [             3:0] arcache,
    output logic       [             2:0] arprot,
    output logic       [             3:0] arqos,
    output logic                          arvalid,
    input  logic                          arready,
    input  logic       [    AXI_ID_W-1:0] rid,
    input  logic       [      AXI_DW-1:0] rdata,
    input  logic       [             1:0] rresp,
    input  logic                          rlast,
    input  logic                          rvalid,
    output logic                          rready
);

  pic_cfg_t                         pic_cfg;
  fence_cfg_t                       fence_cfg;
  nbr_syn_up_t                      syn_up;
  nbr_unf_up_t                      unf_up;
  nbr_flt_up_t                      flt_up;
  nbr_mot_up_t                      mot_up;

  logic        [NUM_RD_CLIENTS-1:0] rd_req_valid;
  logic        [NUM_RD_CLIENTS-1:0] rd_req_ready;
  mem_req_t    [NUM_RD_CLIENTS-1:0] rd_req;
  logic        [NUM_RD_CLIENTS-1:0] rd_rsp_valid;
  mem_rdata_t  [NUM_RD_CLIENTS-1:0] rd_rsp;
  logic        [NUM_WR_CLIENTS-1:0] wr_req_valid;
  logic        [NUM_WR_CLIENTS-1:0] wr_req_ready;
  mem_req_t    [NUM_WR_CLIENTS-1:0] wr_req;
  logic        [NUM_WR_CLIENTS-1:0] wr_data_valid;
  logic        [NUM_WR_CLIENTS-1:0] wr_data_ready;
  mem_wdata_t  [NUM_WR_CLIENTS-1:0] wr_data;
  logic        [NUM_WR_CLIENTS-1:0] wr_rsp_valid;
  logic        [NUM_WR_CLIENTS-1:0] wr_rsp_error;
  // error pulses and the other clients' responses are not looked at here
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [NUM_RD_CLIENTS-1:0] rd_error;
  logic                             wr_error;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    pic_cfg = '0;
    pic_cfg.width_mbs = width_mbs;
    pic_cfg.height_mbs = height_mbs;
    pic_cfg.pic_mbs = pic_mbs;
    pic_cfg.structure = mbaff ? PIC_MBAFF : pic_struct_e'(structure);
    pic_cfg.interlaced = interlaced || mbaff;
    pic_cfg.col_bottom = col_bottom;
    pic_cfg.standard = jpeg ? STD_JPEG : (mpeg2 ? STD_MPEG2 : STD_H264);
    pic_cfg.is_reference = is_reference;
    pic_cfg.col_valid = col_valid;
    pic_cfg.col_dpb = col_dpb;
    pic_cfg.target.luma = fence_base;
    pic_cfg.target.motion = motion;
    pic_cfg.target.scratch = scratch;
    fence_cfg = '0;
    fence_cfg.dpb_valid[0] = 1'b1;
    fence_cfg.dpb_base[0] = fence_base;
    fence_cfg.dpb_base[col_dpb] = col_dpb_base;
    fence_cfg.dpb_size = fence_size;
  end

  assign syn_up_avail = {syn_up.above_avail, syn_up.above_right_avail};
  assign syn_up_above = syn_up.above;
  assign syn_up_right = syn_up.above_right;
  assign unf_up_avail = {unf_up.above_avail, unf_up.above_right_avail};
  assign unf_up_above = unf_up.above;
  assign unf_up_right = unf_up.above_right;
  assign flt_up_avail = flt_up.above_avail;
  assign flt_up_above = flt_up.above;
  assign flt_up_above_top = flt_up.above_top;
  assign mot_up_avail = {mot_up.above_avail, mot_up.above_right_avail, mot_up.above_left_avail};
  assign mot_up_above = mot_up.above;
  assign mot_up_right = mot_up.above_right;
  assign mot_up_left  = mot_up.above_left;
  assign mot_up_above_top = mot_up.above_top;
  assign mot_up_right_top = mot_up.above_right_top;
  assign mot_up_left_top = mot_up.above_left_top;
  assign col_rd_error = rd_error[RD_COL];

  // only the clients of hv_nbr are active
  logic       nbr_rd_valid;
  mem_req_t   nbr_rd_req;
  logic       nbr_wr_valid;
  mem_req_t   nbr_wr_req;
  logic       nbr_wd_valid;
  mem_wdata_t nbr_wd;
  logic       col_rd_valid;
  mem_req_t   col_rd_req;
  logic       mot_wr_req_valid;
  mem_req_t   mot_wr_req;
  logic       mot_wd_valid;
  mem_wdata_t mot_wd;

  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_rd
    if (c == RD_NBR) begin : g_nbr
      assign rd_req_valid[c] = nbr_rd_valid;
      assign rd_req[c] = nbr_rd_req;
    end else if (c == RD_COL) begin : g_col
      assign rd_req_valid[c] = col_rd_valid;
      assign rd_req[c] = col_rd_req;
    end else begin : g_idle
      assign rd_req_valid[c] = 1'b0;
      assign rd_req[c] = '0;
    end
  end

  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_wr
    if (c == WR_NBR) begin : g_nbr
      assign wr_req_valid[c] = nbr_wr_valid;
      assign wr_req[c] = nbr_wr_req;
      assign wr_data_valid[c] = nbr_wd_valid;
      assign wr_data[c] = nbr_wd;
    end else if (c == WR_MOT) begin : g_mot
      assign wr_req_valid[c] = mot_wr_req_valid;
      assign wr_req[c] = mot_wr_req;
      assign wr_data_valid[c] = mot_wd_valid;
      assign wr_data[c] = mot_wd;
    end else begin : g_idle
      assign wr_req_valid[c] = 1'b0;
      assign wr_req[c] = '0;
      assign wr_data_valid[c] = 1'b0;
      assign wr_data[c] = '0;
    end
  end

  hv_nbr u_nbr (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cmd_pic_start            (pic_start),
      .cmd_pic_cfg              (pic_cfg),
      .cmd_fence_cfg            (fence_cfg),
      .cmd_eng_clear            (eng_clear),
      .nbr_cmd_idle             (nbr_idle),
      .vld_nbr_syn_wr_valid     (syn_wr_valid),
      .nbr_vld_syn_wr_ready     (syn_wr_ready),
      .vld_nbr_syn_wr           (syn_wr),
      .nbr_vld_syn_up_valid     (syn_up_valid),
      .vld_nbr_syn_up_ready     (syn_up_ready),
      .nbr_vld_syn_up           (syn_up),
      .ipred_nbr_unf_wr_valid   (unf_wr_valid),
      .nbr_ipred_unf_wr_ready   (unf_wr_ready),
      .ipred_nbr_unf_wr         (unf_wr),
      .nbr_ipred_unf_up_valid   (unf_up_valid),
      .ipred_nbr_unf_up_ready   (unf_up_ready),
      .nbr_ipred_unf_up         (unf_up),
      .dbf_nbr_flt_wr_valid     (flt_wr_valid),
      .nbr_dbf_flt_wr_ready     (flt_wr_ready),
      .dbf_nbr_flt_wr           (flt_wr),
      .nbr_dbf_flt_up_valid     (flt_up_valid),
      .dbf_nbr_flt_up_ready     (flt_up_ready),
      .nbr_dbf_flt_up           (flt_up),
      .mvp_nbr_mot_wr_valid     (mot_wr_valid),
      .nbr_mvp_mot_wr_ready     (mot_wr_ready),
      .mvp_nbr_mot_wr           (mot_wr),
      .nbr_mvp_mot_up_valid     (mot_up_valid),
      .mvp_nbr_mot_up_ready     (mot_up_ready),
      .nbr_mvp_mot_up           (mot_up),
      .mvp_nbr_store_valid      (store_valid),
      .nbr_mvp_store_ready      (store_ready),
      .mvp_nbr_store            (store),
      .nbr_mvp_col_valid        (col_out_valid),
      .mvp_nbr_col_ready        (col_out_ready),
      .nbr_mvp_col              (col_out),
      .nbr_mif_rd_req_valid     (nbr_rd_valid),
      .mif_nbr_rd_req_ready     (rd_req_ready[RD_NBR]),
      .nbr_mif_rd_req           (nbr_rd_req),
      .mif_nbr_rd_rsp_valid     (rd_rsp_valid[RD_NBR]),
      .mif_nbr_rd_rsp           (rd_rsp[RD_NBR]),
      .nbr_mif_wr_req_valid     (nbr_wr_valid),
      .mif_nbr_wr_req_ready     (wr_req_ready[WR_NBR]),
      .nbr_mif_wr_req           (nbr_wr_req),
      .nbr_mif_wr_data_valid    (nbr_wd_valid),
      .mif_nbr_wr_data_ready    (wr_data_ready[WR_NBR]),
      .nbr_mif_wr_data          (nbr_wd),
      .mif_nbr_wr_rsp_valid     (wr_rsp_valid[WR_NBR]),
      .mif_nbr_wr_rsp_error     (wr_rsp_error[WR_NBR]),
      .nbr_mif_col_rd_req_valid (col_rd_valid),
      .mif_nbr_col_rd_req_ready (rd_req_ready[RD_COL]),
      .nbr_mif_col_rd_req       (col_rd_req),
      .mif_nbr_col_rd_rsp_valid (rd_rsp_valid[RD_COL]),
      .mif_nbr_col_rd_rsp       (rd_rsp[RD_COL]),
      .nbr_mif_mot_wr_req_valid (mot_wr_req_valid),
      .mif_nbr_mot_wr_req_ready (wr_req_ready[WR_MOT]),
      .nbr_mif_mot_wr_req       (mot_wr_req),
      .nbr_mif_mot_wr_data_valid(mot_wd_valid),
      .mif_nbr_mot_wr_data_ready(wr_data_ready[WR_MOT]),
      .nbr_mif_mot_wr_data      (mot_wd),
      .mif_nbr_mot_wr_rsp_valid (wr_rsp_valid[WR_MOT]),
      .mif_nbr_mot_wr_rsp_error (wr_rsp_error[WR_MOT])
  );

  hv_mif #(
      .AXI_DW(AXI_DW)
  ) u_mif (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cmd_mif_drain        (drain),
      .cmd_fence_cfg        (fence_cfg),
      .cli_mif_rd_req_valid (rd_req_valid),
      .mif_cli_rd_req_ready (rd_req_ready),
      .cli_mif_rd_req       (rd_req),
      .mif_cli_rd_rsp_valid (rd_rsp_valid),
      .mif_cli_rd_rsp       (rd_rsp),
      .cli_mif_wr_req_valid (wr_req_valid),
      .mif_cli_wr_req_ready (wr_req_ready),
      .cli_mif_wr_req       (wr_req),
      .cli_mif_wr_data_valid(wr_data_valid),
      .mif_cli_wr_data_ready(wr_data_ready),
      .cli_mif_wr_data      (wr_data),
      .mif_cli_wr_rsp_valid (wr_rsp_valid),
      .mif_cli_wr_rsp_error (wr_rsp_error),
      .mif_cmd_rd_error     (rd_error),
      .mif_cmd_wr_error     (wr_error),
      .mif_cmd_fence_error  (fence_error),
      .mif_cmd_idle         (mif_idle),
      .awid                 (awid),
      .awaddr               (awaddr),
      .awlen                (awlen),
      .awsize               (awsize),
      .awburst              (awburst),
      .awlock               (awlock),
      .awcache              (awcache),
      .awprot               (awprot),
      .awqos                (awqos),
      .awvalid              (awvalid),
      .awready              (awready),
      .wdata                (wdata),
      .wstrb                (wstrb),
      .wlast                (wlast),
      .wvalid               (wvalid),
      .wready               (wready),
      .bid                  (bid),
      .bresp                (bresp),
      .bvalid               (bvalid),
      .bready               (bready),
      .arid                 (arid),
      .araddr               (araddr),
      .arlen                (arlen),
      .arsize               (arsize),
      .arburst              (arburst),
      .arlock               (arlock),
      .arcache              (arcache),
      .arprot               (arprot),
      .arqos                (arqos),
      .arvalid              (arvalid),
      .arready              (arready),
      .rid                  (rid),
      .rdata                (rdata),
      .rresp                (rresp),
      .rlast                (rlast),
      .rvalid               (rvalid),
      .rready               (rready)
  );

endmodule
