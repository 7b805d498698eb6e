module hv_dbf
  import hv_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     cmd_pic_start,
    input  pic_cfg_t                 cmd_pic_cfg,
    input  logic                     cmd_eng_clear,
    output logic                     dbf_cmd_idle,
    input  logic                     ipred_dbf_pix_valid,
    output logic                     dbf_ipred_pix_ready,
    input  pix_blk_t                 ipred_dbf_pix,
    input  logic                     ipred_dbf_mb_valid,
    output logic                     dbf_ipred_mb_ready,
    input  mb_rec_t                  ipred_dbf_mb,
    output logic                     dbf_nbr_flt_wr_valid,
    input  logic                     nbr_dbf_flt_wr_ready,
    output nbr_flt_t                 dbf_nbr_flt_wr,
    input  logic                     nbr_dbf_flt_up_valid,
    output logic                     dbf_nbr_flt_up_ready,
    input  nbr_flt_up_t              nbr_dbf_flt_up,
    output logic                     dbf_cmd_slot_free_valid,
    output logic        [SLOT_W-1:0] dbf_cmd_slot_free,
    output logic                     dbf_cmd_pic_done,
    output logic                     dbf_mif_wr_req_valid,
    input  logic                     mif_dbf_wr_req_ready,
    output mem_req_t                 dbf_mif_wr_req,
    output logic                     dbf_mif_wr_data_valid,
    input  logic                     mif_dbf_wr_data_ready,
    output mem_wdata_t               dbf_mif_wr_data,
    input  logic                     mif_dbf_wr_rsp_valid,
    input  logic                     mif_dbf_wr_rsp_error
);

  logic filt_idle;
  logic wr_idle;
  logic nv12_idle;
  logic out_idle;

  logic snap_valid;
  logic snap_ready;
  logic [39:0][15:0][PIX_W-1:0] snap_luma;
  logic [19:0][7:0][PIX_W-1:0] snap_cb;
  logic [19:0][7:0][PIX_W-1:0] snap_cr;
  nbr_flt_t snap_record;
  nbr_flt_t snap_record_top;
  logic [MB_X_W-1:0] snap_mb_x;
  logic [MB_Y_W-1:0] snap_mb_y;
  logic snap_above;
  logic snap_row_end;
  logic snap_last_in_pic;
  logic patch_valid;
  logic [31:0][3:0][PIX_W-1:0] patch_luma;
  logic [15:0][3:0][PIX_W-1:0] patch_cb;
  logic [15:0][3:0][PIX_W-1:0] patch_cr;

  logic tile_valid;
  logic tile_ready;
  logic [ADDR_W-1:0] tile_addr;
  logic [DATA_W-1:0] tile_data;
  logic tile_last;
  logic col_ready;
  logic fill_valid;
  logic [5:0] fill_entry;
  logic [DATA_W-1:0] fill_data;
  logic col_done;
  logic [MB_X_W-1:0] col_mb_x;
  logic [MB_Y_W-1:0] col_mb_y;
  logic col_above;
  logic col_row_end;
  logic col_last_row;
  logic job_done;
  logic job_last_in_pic;

  logic nv_valid;
  logic nv_ready;
  logic [ADDR_W-1:0] nv_addr;
  logic [DATA_W-1:0] nv_data;
  logic [STRB_W-1:0] nv_strb;
  logic nv_last;

  logic pic_last_pending;

  // write errors are reported to the command unit by the memory interface
  /* verilator lint_off UNUSEDSIGNAL */
  logic rsp_error_unused;
  assign rsp_error_unused = mif_dbf_wr_rsp_error;
  /* verilator lint_on UNUSEDSIGNAL */

  // hv_dbf_filt passes mpeg-2 pictures unfiltered by its jpeg path, so it is told they are jpeg
  // pictures. The writer sees the true standard.
  pic_cfg_t filt_cfg;

  always_comb begin
    filt_cfg = cmd_pic_cfg;
    if (cmd_pic_cfg.standard == STD_MPEG2) begin
      filt_cfg.standard = STD_JPEG;
    end
  end

  hv_dbf_filt u_filt (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (cmd_eng_clear),
      .pic_cfg         (filt_cfg),
      .pix_valid       (ipred_dbf_pix_valid),
      .pix_ready       (dbf_ipred_pix_ready),
      .pix             (ipred_dbf_pix),
      .mb_valid        (ipred_dbf_mb_valid),
      .mb_ready        (dbf_ipred_mb_ready),
      .mb              (ipred_dbf_mb),
      .up_valid        (nbr_dbf_flt_up_valid),
      .up_ready        (dbf_nbr_flt_up_ready),
      .up              (nbr_dbf_flt_up),
      .slot_free_valid (dbf_cmd_slot_free_valid),
      .slot_free       (dbf_cmd_slot_free),
      .snap_valid      (snap_valid),
      .snap_ready      (snap_ready),
      .snap_luma       (snap_luma),
      .snap_cb         (snap_cb),
      .snap_cr         (snap_cr),
      .snap_record     (snap_record),
      .snap_record_top (snap_record_top),
      .snap_mb_x       (snap_mb_x),
      .snap_mb_y       (snap_mb_y),
      .snap_above      (snap_above),
      .snap_row_end    (snap_row_end),
      .snap_last_in_pic(snap_last_in_pic),
      .patch_valid     (patch_valid),
      .patch_luma      (patch_luma),
      .patch_cb        (patch_cb),
      .patch_cr        (patch_cr),
      .idle            (filt_idle)
  );

  hv_dbf_wr u_wr (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (cmd_eng_clear),
      .pic_start       (cmd_pic_start),
      .pic_cfg         (cmd_pic_cfg),
      .snap_valid      (snap_valid),
      .snap_ready      (snap_ready),
      .snap_luma       (snap_luma),
      .snap_cb         (snap_cb),
      .snap_cr         (snap_cr),
      .snap_record     (snap_record),
      .snap_record_top (snap_record_top),
      .snap_mb_x       (snap_mb_x),
      .snap_mb_y       (snap_mb_y),
      .snap_above      (snap_above),
      .snap_row_end    (snap_row_end),
      .snap_last_in_pic(snap_last_in_pic),
      .patch_valid     (patch_valid),
      .patch_luma      (patch_luma),
      .patch_cb        (patch_cb),
      .patch_cr        (patch_cr),
      .nbr_wr_valid    (dbf_nbr_flt_wr_valid),
      .nbr_wr_ready    (nbr_dbf_flt_wr_ready),
      .nbr_wr          (dbf_nbr_flt_wr),
      .tile_valid      (tile_valid),
      .tile_ready      (tile_ready),
      .tile_addr       (tile_addr),
      .tile_data       (tile_data),
      .tile_last       (tile_last),
      .col_ready       (col_ready),
      .fill_valid      (fill_valid),
      .fill_entry      (fill_entry),
      .fill_data       (fill_data),
      .col_done        (col_done),
      .col_mb_x        (col_mb_x),
      .col_mb_y        (col_mb_y),
      .col_above       (col_above),
      .col_row_end     (col_row_end),
      .col_last_row    (col_last_row),
      .job_done        (job_done),
      .job_last_in_pic (job_last_in_pic),
      .idle            (wr_idle)
  );

  hv_dbf_nv12 u_nv12 (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (cmd_eng_clear),
      .pic_start   (cmd_pic_start),
      .pic_cfg     (cmd_pic_cfg),
      .col_ready   (col_ready),
      .fill_valid  (fill_valid),
      .fill_entry  (fill_entry),
      .fill_data   (fill_data),
      .col_done    (col_done),
      .col_mb_x    (col_mb_x),
      .col_mb_y    (col_mb_y),
      .col_above   (col_above),
      .col_row_end (col_row_end),
      .col_last_row(col_last_row),
      .nv_valid    (nv_valid),
      .nv_ready    (nv_ready),
      .nv_addr     (nv_addr),
      .nv_data     (nv_data),
      .nv_strb     (nv_strb),
      .nv_last     (nv_last),
      .idle        (nv12_idle)
  );

  hv_dbf_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (cmd_eng_clear),
      .tile_valid   (tile_valid),
      .tile_ready   (tile_ready),
      .tile_addr    (tile_addr),
      .tile_data    (tile_data),
      .tile_last    (tile_last),
      .nv_valid     (nv_valid),
      .nv_ready     (nv_ready),
      .nv_addr      (nv_addr),
      .nv_data      (nv_data),
      .nv_strb      (nv_strb),
      .nv_last      (nv_last),
      .wr_req_valid (dbf_mif_wr_req_valid),
      .wr_req_ready (mif_dbf_wr_req_ready),
      .wr_req       (dbf_mif_wr_req),
      .wr_data_valid(dbf_mif_wr_data_valid),
      .wr_data_ready(mif_dbf_wr_data_ready),
      .wr_data      (dbf_mif_wr_data),
      .wr_rsp_valid (mif_dbf_wr_rsp_valid),
      .idle         (out_idle)
  );

  // picture completion once the last macroblock's writes have all been answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pic_last_pending <= 1'b0;
      dbf_cmd_pic_done <= 1'b0;
    end else if (cmd_eng_clear) begin
      pic_last_pending <= 1'b0;
      dbf_cmd_pic_done <= 1'b0;
    end else begin
      dbf_cmd_pic_done <= 1'b0;
      if (job_done && job_last_in_pic) begin
        pic_last_pending <= 1'b1;
      end else if (pic_last_pending && nv12_idle && out_idle) begin
        pic_last_pending <= 1'b0;
        dbf_cmd_pic_done <= 1'b1;
      end
    end
  end

  assign dbf_cmd_idle = filt_idle && wr_idle && nv12_idle && out_idle && !pic_last_pending;

endmodule
