module hv_cmd_desc
  import hv_pkg::*;
  import hv_cmd_pkg::*;
#(
    parameter bit MPEG2_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // descriptor words, stable from start until done
    input logic                                   fetch_desc_start,
    input logic       [DESC_KEEP_WORDS-1:0][31:0] fetch_desc_words,
    input logic                                   fetch_desc_axi_error,
    // only the configuration fields of the stream are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input stream_sw_t                             fetch_desc_stream_sw,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [       STREAM_W-1:0]       fetch_desc_stream,
    input logic       [     RING_IDX_W-1:0]       fetch_desc_entry,

    output logic      desc_fetch_done,
    output next_pic_t desc_fetch_pic
);

  // descriptor word indices
  localparam int unsigned W_CTRL = 0;
  localparam int unsigned W_SIZE = 1;
  localparam int unsigned W_CROP_XY = 2;
  localparam int unsigned W_CROP_WH = 3;
  localparam int unsigned W_QP_OFFSET = 4;
  localparam int unsigned W_POC = 5;
  localparam int unsigned W_BS_ADDR = 6;
  localparam int unsigned W_BS_LEN = 8;
  localparam int unsigned W_SLICE_LIST = 10;
  localparam int unsigned W_SLICE_COUNT = 12;
  localparam int unsigned W_SCALING = 13;
  localparam int unsigned W_QUANT = 15;
  localparam int unsigned W_HUFF = 17;
  localparam int unsigned W_OUT_LUMA = 19;
  localparam int unsigned W_OUT_CHROMA = 21;
  localparam int unsigned W_OUT_PITCH = 23;
  localparam int unsigned W_STD0 = 24;
  localparam int unsigned W_STD1 = 25;
  localparam int unsigned W_STD2 = 26;
  localparam int unsigned W_REFS = 27;
  localparam int unsigned W_COLOC = 28;
  localparam int unsigned W_FIELD_POC = 29;

  localparam logic [MB_DIM_W-1:0] MIN_DIM_MBS = MB_DIM_W'(3);
  localparam int unsigned PROD_W = 2 * MB_DIM_W;
  localparam int unsigned LIMIT_W = 33;
  localparam int unsigned MCU_SHIFT_SMALL = 3;
  localparam int unsigned MCU_SHIFT_LARGE = 4;
  localparam logic [1:0] JPEG_ONE_COMPONENT = 2'd0;
  localparam logic [1:0] JPEG_THREE_COMPONENTS = 2'd2;
  localparam logic [1:0] M2_CODED_I = 2'd0;
  localparam logic [1:0] M2_CODED_P = 2'd1;
  localparam logic [1:0] M2_CODED_B = 2'd2;
  localparam logic [1:0] M2_CODED_D = 2'd3;

  // reserved bits of d_ctrl are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] d_ctrl;
  logic [31:0] d_coloc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ADDR_W-1:0] d_quant;
  logic [ADDR_W-1:0] d_huff;
  logic [ADDR_W-1:0] d_out_luma;
  logic [ADDR_W-1:0] d_out_chroma;
  logic [15:0] d_pitch;
  std_e d_std;
  pic_struct_e d_structure;
  chroma_fmt_e d_chroma;
  logic [MB_DIM_W-1:0] d_width;
  logic [MB_DIM_W-1:0] d_height;
  logic [PIX_DIM_W-1:0] d_crop_x;
  logic [PIX_DIM_W-1:0] d_crop_y;
  logic [PIX_DIM_W-1:0] d_crop_w;
  logic [PIX_DIM_W-1:0] d_crop_h;
  logic raster_out;
  logic field_pic;
  logic paired_rows;
  logic [MB_DIM_W-1:0] pic_rows;

  // jpeg scan and mcu grid
  logic jpeg;
  chroma_fmt_e sampling;
  jpeg_cfg_t d_jpeg;
  logic [MB_DIM_W-1:0] grid_cols_small;
  logic [MB_DIM_W-1:0] grid_cols_large;
  logic [MB_DIM_W-1:0] grid_rows_small;
  logic [MB_DIM_W-1:0] grid_rows_large;
  logic [MB_DIM_W-1:0] grid_cols;
  logic [MB_DIM_W-1:0] grid_rows;
  logic [MB_DIM_W-1:0] count_cols;
  logic [MB_DIM_W-1:0] count_rows;
  logic jpeg_error;

  // mpeg-2 picture coding extension and references
  logic mpeg2;
  logic [1:0] m2_coded;
  mpeg2_cfg_t d_mpeg2;

  // stage 1
  logic valid_s1;
  logic axi_error_s1;
  logic early_error_s1;
  logic unsupported_s1;
  logic raster_out_s1;
  logic jpeg_s1;
  logic mpeg2_s1;
  logic [PROD_W-1:0] mbs_s1;
  logic [PIX_DIM_W:0] x_end_s1;
  logic [PIX_DIM_W:0] y_end_s1;
  logic [PIX_DIM_W:0] row_bytes_s1;
  logic [MB_DIM_W-1:0] size_width_s1;
  logic [MB_DIM_W-1:0] size_height_s1;
  next_pic_t pic_s1;

  // stage 2
  logic slice_error;
  logic len_error;
  logic crop_error;
  logic pitch_error;
  logic [LIMIT_W-1:0] len_limit;

  always_comb begin
    d_ctrl = fetch_desc_words[W_CTRL];
    d_coloc = fetch_desc_words[W_COLOC];
    d_std = std_e'(d_ctrl[1:0]);
    d_structure = pic_struct_e'(d_ctrl[3:2]);
    d_chroma = chroma_fmt_e'(d_ctrl[9:8]);
    d_width = MB_DIM_W'(fetch_desc_words[W_SIZE][8:0]);
    d_height = MB_DIM_W'(fetch_desc_words[W_SIZE][24:16]);
    d_crop_x = fetch_desc_words[W_CROP_XY][12:0];
    d_crop_y = fetch_desc_words[W_CROP_XY][28:16];
    d_crop_w = fetch_desc_words[W_CROP_WH][12:0];
    d_crop_h = fetch_desc_words[W_CROP_WH][28:16];
    d_quant = {fetch_desc_words[W_QUANT+1][7:0], fetch_desc_words[W_QUANT]};
    d_huff = {fetch_desc_words[W_HUFF+1][7:0], fetch_desc_words[W_HUFF]};
    d_out_luma = {fetch_desc_words[W_OUT_LUMA+1][7:0], fetch_desc_words[W_OUT_LUMA]};
    d_out_chroma = {fetch_desc_words[W_OUT_CHROMA+1][7:0], fetch_desc_words[W_OUT_CHROMA]};
    d_pitch = fetch_desc_words[W_OUT_PITCH][15:0];
    raster_out = (fetch_desc_stream_sw.out_fmt == OUT_NV12) || (d_std == STD_JPEG);
    field_pic = (d_structure == PIC_TOP) || (d_structure == PIC_BOTTOM);
    paired_rows = field_pic || (d_structure == PIC_MBAFF);
    pic_rows = field_pic ? (d_height >> 1) : d_height;
  end

  // the mcu grid rounds the crop window up to 8 or 16 pixels, and its size replaces d_size
  always_comb begin
    jpeg = d_std == STD_JPEG;
    sampling = chroma_fmt_e'(fetch_desc_words[W_STD0][3:2]);
    d_jpeg.components_minus1 = fetch_desc_words[W_STD0][1:0];
    d_jpeg.restart_interval = fetch_desc_words[W_STD1][15:0];
    for (int c = 0; c < 3; c++) begin
      d_jpeg.quant_table[c] = fetch_desc_words[W_STD2][8*c+:2];
      d_jpeg.dc_table[c] = fetch_desc_words[W_STD2][8*c+2];
      d_jpeg.ac_table[c] = fetch_desc_words[W_STD2][8*c+3];
    end
    // a window wider or higher than d_size is rejected, so the grid fits the field
    grid_cols_small = MB_DIM_W'(({1'b0, d_crop_w} + (PIX_DIM_W + 1)'(7)) >> MCU_SHIFT_SMALL);
    grid_cols_large = MB_DIM_W'(({1'b0, d_crop_w} + (PIX_DIM_W + 1)'(15)) >> MCU_SHIFT_LARGE);
    grid_rows_small = MB_DIM_W'(({1'b0, d_crop_h} + (PIX_DIM_W + 1)'(7)) >> MCU_SHIFT_SMALL);
    grid_rows_large = MB_DIM_W'(({1'b0, d_crop_h} + (PIX_DIM_W + 1)'(15)) >> MCU_SHIFT_LARGE);
    grid_cols = (sampling == CHROMA_420 || sampling == CHROMA_422) ? grid_cols_large :
        grid_cols_small;
    grid_rows = (sampling == CHROMA_420) ? grid_rows_large : grid_rows_small;
    count_cols = jpeg ? grid_cols : d_width;
    count_rows = jpeg ? grid_rows : pic_rows;
    jpeg_error = jpeg && (d_quant == '0 || d_huff == '0 || d_crop_x != '0 || d_crop_y != '0 ||
        d_jpeg.components_minus1 !=
        ((sampling == CHROMA_MONO) ? JPEG_ONE_COMPONENT : JPEG_THREE_COMPONENTS));
  end

  // d_std0 holds picture_coding_type minus 1
  always_comb begin
    mpeg2 = d_std == STD_MPEG2;
    m2_coded = fetch_desc_words[W_STD0][1:0];
    unique case (m2_coded)
      M2_CODED_I: d_mpeg2.coding_type = SLICE_I;
      M2_CODED_P: d_mpeg2.coding_type = SLICE_P;
      M2_CODED_B: d_mpeg2.coding_type = SLICE_B;
      default:    d_mpeg2.coding_type = SLICE_I;
    endcase
    d_mpeg2.intra_dc_precision = fetch_desc_words[W_STD0][3:2];
    d_mpeg2.q_scale_type = fetch_desc_words[W_STD0][4];
    d_mpeg2.alternate_scan = fetch_desc_words[W_STD0][5];
    d_mpeg2.intra_vlc_format = fetch_desc_words[W_STD0][6];
    d_mpeg2.frame_pred_frame_dct = fetch_desc_words[W_STD0][7];
    d_mpeg2.concealment_motion_vectors = fetch_desc_words[W_STD0][8];
    d_mpeg2.top_field_first = fetch_desc_words[W_STD0][9];
    d_mpeg2.second_field = fetch_desc_words[W_STD0][10];
    d_mpeg2.f_code = fetch_desc_words[W_STD0][31:16];
    d_mpeg2.forward_dpb = fetch_desc_words[W_REFS][4:0];
    d_mpeg2.backward_dpb = fetch_desc_words[W_REFS][12:8];
  end

  // checks that need no product
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      axi_error_s1 <= 1'b0;
      early_error_s1 <= 1'b0;
      unsupported_s1 <= 1'b0;
      raster_out_s1 <= 1'b0;
      jpeg_s1 <= 1'b0;
      mpeg2_s1 <= 1'b0;
      mbs_s1 <= '0;
      x_end_s1 <= '0;
      y_end_s1 <= '0;
      row_bytes_s1 <= '0;
      size_width_s1 <= '0;
      size_height_s1 <= '0;
      pic_s1 <= '0;
    end else begin
      valid_s1 <= fetch_desc_start;
      if (fetch_desc_start) begin
        axi_error_s1 <= fetch_desc_axi_error;
        early_error_s1 <= (d_std != fetch_desc_stream_sw.standard) ||
            (d_width < MIN_DIM_MBS) || (d_width > fetch_desc_stream_sw.width_mbs) ||
            (d_height < MIN_DIM_MBS) || (d_height > fetch_desc_stream_sw.height_mbs) ||
            (d_std != STD_JPEG && N_DPB_W'(d_ctrl[20:16]) >= fetch_desc_stream_sw.n_dpb) ||
            (d_ctrl[14] && N_DPB_W'(d_ctrl[25:21]) >= fetch_desc_stream_sw.n_dpb) ||
            (d_coloc[7] && N_DPB_W'(d_coloc[4:0]) >= fetch_desc_stream_sw.n_dpb) ||
            (d_structure != PIC_FRAME && !fetch_desc_stream_sw.interlaced) ||
            (paired_rows && d_height[0]) || (mpeg2 && d_structure == PIC_MBAFF) ||
            d_crop_x[0] || d_crop_y[0] || (d_crop_w == '0) || (d_crop_h == '0) ||
            (raster_out && (d_out_luma[3:0] != '0 || d_out_chroma[3:0] != '0 ||
                            d_pitch[3:0] != '0)) ||
            jpeg_error;
        unsupported_s1 <= (mpeg2 && (!MPEG2_EN || m2_coded == M2_CODED_D)) || (d_std == STD_MPEG4) ||
            (d_std == STD_H264 && (d_ctrl[26] || (d_chroma != CHROMA_MONO && d_chroma != CHROMA_420)));
        raster_out_s1 <= raster_out;
        jpeg_s1 <= jpeg;
        mpeg2_s1 <= mpeg2;
        mbs_s1 <= count_cols * count_rows;
        x_end_s1 <= {1'b0, d_crop_x} + {1'b0, d_crop_w};
        y_end_s1 <= {1'b0, d_crop_y} + {1'b0, d_crop_h};
        row_bytes_s1 <= (jpeg && sampling == CHROMA_444) ? {d_crop_w, 1'b0} : {1'b0, d_crop_w};
        size_width_s1 <= d_width;
        size_height_s1 <= d_height;
        pic_s1 <= '{
            stream: fetch_desc_stream,
            entry: fetch_desc_entry,
            status: STATUS_OK,
            standard: d_std,
            structure: d_structure,
            chroma: d_chroma,
            interlaced: fetch_desc_stream_sw.interlaced,
            is_reference: d_ctrl[4],
            cabac: d_ctrl[5],
            transform_8x8_mode: d_ctrl[6],
            constrained_intra_pred: d_ctrl[7],
            weighted_pred: d_ctrl[10],
            weighted_bipred_idc: d_ctrl[12:11],
            direct_8x8_inference: d_ctrl[13],
            cb_qp_offset: fetch_desc_words[W_QP_OFFSET][4:0],
            cr_qp_offset: fetch_desc_words[W_QP_OFFSET][12:8],
            width_mbs: d_width,
            height_mbs: d_height,
            pic_mbs: '0,
            target_dpb: d_ctrl[20:16],
            conceal_ref_valid: d_ctrl[14],
            conceal_ref_dpb: d_ctrl[25:21],
            col_valid: d_coloc[7],
            col_dpb: d_coloc[4:0],
            col_bottom: d_coloc[5],
            poc: fetch_desc_words[W_POC],
            field_poc_delta: fetch_desc_words[W_FIELD_POC],
            n_dpb: fetch_desc_stream_sw.n_dpb,
            out_fmt: fetch_desc_stream_sw.out_fmt,
            out_luma: d_out_luma,
            out_chroma: d_out_chroma,
            out_pitch: d_pitch,
            crop_x: d_crop_x,
            crop_y: d_crop_y,
            crop_width: d_crop_w,
            crop_height: d_crop_h,
            bs_addr: {fetch_desc_words[W_BS_ADDR+1][7:0], fetch_desc_words[W_BS_ADDR]},
            bs_len: fetch_desc_words[W_BS_LEN],
            slice_list: {fetch_desc_words[W_SLICE_LIST+1][7:0], fetch_desc_words[W_SLICE_LIST]},
            slice_count: fetch_desc_words[W_SLICE_COUNT][SLICE_NUM_W-1:0],
            scaling: {fetch_desc_words[W_SCALING+1][7:0], fetch_desc_words[W_SCALING]},
            quant: d_quant,
            huff: d_huff,
            jpeg: '0,
            mpeg2: '0
        };

        // jpeg pictures carry the mcu grid and the scan, and none of the h.264 fields
        if (jpeg) begin
          pic_s1.structure <= PIC_FRAME;
          pic_s1.chroma <= sampling;
          pic_s1.interlaced <= 1'b0;
          pic_s1.is_reference <= 1'b0;
          pic_s1.cabac <= 1'b0;
          pic_s1.transform_8x8_mode <= 1'b0;
          pic_s1.constrained_intra_pred <= 1'b0;
          pic_s1.weighted_pred <= 1'b0;
          pic_s1.weighted_bipred_idc <= '0;
          pic_s1.direct_8x8_inference <= 1'b0;
          pic_s1.cb_qp_offset <= '0;
          pic_s1.cr_qp_offset <= '0;
          pic_s1.width_mbs <= grid_cols;
          pic_s1.height_mbs <= grid_rows;
          pic_s1.target_dpb <= '0;
          pic_s1.conceal_ref_valid <= 1'b0;
          pic_s1.conceal_ref_dpb <= '0;
          pic_s1.col_valid <= 1'b0;
          pic_s1.col_dpb <= '0;
          pic_s1.col_bottom <= 1'b0;
          pic_s1.poc <= '0;
          pic_s1.field_poc_delta <= '0;
          pic_s1.out_fmt <= OUT_NV12;
          pic_s1.scaling <= '0;
          pic_s1.jpeg <= d_jpeg;
        end

        // mpeg-2 pictures are 4:2:0 and carry none of the h.264 coding fields
        if (mpeg2) begin
          pic_s1.chroma <= CHROMA_420;
          pic_s1.cabac <= 1'b0;
          pic_s1.transform_8x8_mode <= 1'b0;
          pic_s1.constrained_intra_pred <= 1'b0;
          pic_s1.weighted_pred <= 1'b0;
          pic_s1.weighted_bipred_idc <= '0;
          pic_s1.direct_8x8_inference <= 1'b0;
          pic_s1.cb_qp_offset <= '0;
          pic_s1.cr_qp_offset <= '0;
          pic_s1.col_valid <= 1'b0;
          pic_s1.col_dpb <= '0;
          pic_s1.col_bottom <= 1'b0;
          pic_s1.poc <= '0;
          pic_s1.field_poc_delta <= '0;
          pic_s1.scaling <= '0;
          pic_s1.mpeg2 <= MPEG2_EN ? d_mpeg2 : '0;
        end
      end
    end
  end

  // checks against the macroblock count
  always_comb begin
    len_limit = jpeg_s1 ? (LIMIT_W'(mbs_s1) << $clog2(JPEG_MAX_BYTES_PER_MB)) :
        mpeg2_s1 ? (LIMIT_W'(mbs_s1) << $clog2(MPEG_MAX_BYTES_PER_MB)) :
        (LIMIT_W'(mbs_s1) << $clog2(H264_MAX_BYTES_PER_MB));
    len_limit = len_limit + LIMIT_W'(MAX_BYTES_SLACK);
    slice_error = (pic_s1.slice_count == '0) || (PROD_W'(pic_s1.slice_count) > mbs_s1) ||
        (jpeg_s1 && pic_s1.slice_count != SLICE_NUM_W'(1));
    len_error = LIMIT_W'(pic_s1.bs_len) > len_limit;
    crop_error = (x_end_s1 > {size_width_s1, 4'h0}) || (y_end_s1 > {size_height_s1, 4'h0});
    pitch_error = raster_out_s1 && ({3'b000, pic_s1.out_pitch} < 19'(row_bytes_s1));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_fetch_done <= 1'b0;
      desc_fetch_pic  <= '0;
    end else begin
      desc_fetch_done <= valid_s1;
      if (valid_s1) begin
        desc_fetch_pic <= pic_s1;
        desc_fetch_pic.pic_mbs <= mbs_s1[MB_ADDR_W-1:0];
        // an mpeg-2 picture is parsed from the first entry of its list alone
        if (mpeg2_s1) desc_fetch_pic.slice_count <= SLICE_NUM_W'(1);
        if (axi_error_s1) begin
          desc_fetch_pic.status <= STATUS_AXI_ERROR;
        end else if (early_error_s1 || slice_error || len_error || crop_error || pitch_error) begin
          desc_fetch_pic.status <= STATUS_DESC_ERROR;
        end else if (unsupported_s1) begin
          desc_fetch_pic.status <= STATUS_UNSUPPORTED;
        end else begin
          desc_fetch_pic.status <= STATUS_OK;
        end
      end
    end
  end

endmodule
