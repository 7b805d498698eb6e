module hv_dbf_wr
  import hv_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   clear,
    input  logic                                   pic_start,
    // only some fields of the shared configuration are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pic_cfg_t                               pic_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   snap_valid,
    output logic                                   snap_ready,
    input  logic     [      39:0][15:0][PIX_W-1:0] snap_luma,
    input  logic     [      19:0][ 7:0][PIX_W-1:0] snap_cb,
    input  logic     [      19:0][ 7:0][PIX_W-1:0] snap_cr,
    input  nbr_flt_t                               snap_record,
    input  nbr_flt_t                               snap_record_top,
    input  logic     [MB_X_W-1:0]                  snap_mb_x,
    input  logic     [MB_Y_W-1:0]                  snap_mb_y,
    input  logic                                   snap_above,
    input  logic                                   snap_row_end,
    input  logic                                   snap_last_in_pic,
    input  logic                                   patch_valid,
    input  logic     [      31:0][ 3:0][PIX_W-1:0] patch_luma,
    input  logic     [      15:0][ 3:0][PIX_W-1:0] patch_cb,
    input  logic     [      15:0][ 3:0][PIX_W-1:0] patch_cr,
    output logic                                   nbr_wr_valid,
    input  logic                                   nbr_wr_ready,
    output nbr_flt_t                               nbr_wr,
    output logic                                   tile_valid,
    input  logic                                   tile_ready,
    output logic     [ADDR_W-1:0]                  tile_addr,
    output logic     [DATA_W-1:0]                  tile_data,
    output logic                                   tile_last,
    input  logic                                   col_ready,
    output logic                                   fill_valid,
    output logic     [       5:0]                  fill_entry,
    output logic     [DATA_W-1:0]                  fill_data,
    output logic                                   col_done,
    output logic     [MB_X_W-1:0]                  col_mb_x,
    output logic     [MB_Y_W-1:0]                  col_mb_y,
    output logic                                   col_above,
    output logic                                   col_row_end,
    output logic                                   col_last_row,
    output logic                                   job_done,
    output logic                                   job_last_in_pic,
    output logic                                   idle
);

  // an MBAFF pair takes 8 luma and 4 chroma rows above, other pictures 4 and 4
  localparam int unsigned LUMA_ROWS = 40;
  localparam int unsigned CHROMA_ROWS = 20;
  localparam int unsigned ABOVE_ROWS = 4;
  localparam int unsigned PAIR_ABOVE_ROWS = 8;
  localparam int unsigned CHROMA_ENTRY = 20;
  localparam int unsigned MCU_ROWS = 8;
  localparam int unsigned TALL_MCU_ROWS = 16;

  typedef enum logic [1:0] {
    ST_EMPTY,
    ST_WAIT_PATCH,
    ST_BUSY
  } state_e;

  // tile parts, each one burst, or two halves when interlaced or a field picture, the bottom
  // parts for the bottom macroblock of an MBAFF pair only
  localparam logic [2:0] PART_LUMA_ABOVE = 3'd0;
  localparam logic [2:0] PART_LUMA = 3'd1;
  localparam logic [2:0] PART_LUMA_BOTTOM = 3'd2;
  localparam logic [2:0] PART_CHROMA_ABOVE = 3'd3;
  localparam logic [2:0] PART_CHROMA = 3'd4;
  localparam logic [2:0] PART_CHROMA_BOTTOM = 3'd5;

  state_e state;
  logic [LUMA_ROWS-1:0][15:0][PIX_W-1:0] buf_luma;
  logic [CHROMA_ROWS-1:0][7:0][PIX_W-1:0] buf_cb;
  logic [CHROMA_ROWS-1:0][7:0][PIX_W-1:0] buf_cr;
  nbr_flt_t buf_record;
  nbr_flt_t buf_record_top;
  logic [MB_X_W-1:0] buf_mb_x;
  logic [MB_Y_W-1:0] buf_mb_y;
  logic buf_above;
  logic buf_row_end;
  logic buf_last_row;
  logic buf_last_in_pic;

  logic [ADDR_W-1:0] tile_luma_base;
  logic [ADDR_W-1:0] tile_chroma_base;
  logic [ADDR_W-1:0] tile_luma_above;
  logic [ADDR_W-1:0] tile_chroma_above;
  logic [ADDR_W-1:0] tile_luma_below;
  logic [ADDR_W-1:0] tile_chroma_below;
  logic [ADDR_W-1:0] row_luma_skip;
  logic [ADDR_W-1:0] row_chroma_skip;
  logic [ADDR_W-1:0] row_luma_bytes;
  logic [ADDR_W-1:0] row_chroma_bytes;

  logic job_started;
  logic [1:0] nbr_pending;
  logic [2:0] part;
  logic half;
  logic [3:0] beat;
  logic parts_done;
  logic part_valid;
  logic [3:0] part_first_row;
  logic [4:0] part_rows;
  logic [3:0] part_last_beat;
  logic part_chroma;
  logic part_above;
  logic part_halves;
  logic [3:0] row;
  logic [3:0] slot;
  logic part_bottom;
  logic [5:0] buf_row;
  logic [DATA_W-1:0] row_data;
  logic tiled_enable;
  logic raster_enable;
  logic step;
  logic last_beat;
  logic [MB_DIM_W-1:0] pic_rows;
  logic interlaced;
  logic field_pic;
  logic bottom_field;
  logic mbaff;

  logic mpeg2;

  // JPEG sampling
  logic jpeg;
  logic mcu_narrow;
  logic mcu_tall;
  logic chroma_none;
  logic chroma_full;
  logic column_full;
  logic [5:0] mcu_chroma_entry;

  // the structure, output format and sampling are taken at the picture start, so neither the
  // record nor the tile output depends on the configuration input in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tiled_enable <= 1'b0;
      raster_enable <= 1'b0;
      interlaced <= 1'b0;
      field_pic <= 1'b0;
      bottom_field <= 1'b0;
      mbaff <= 1'b0;
      mpeg2 <= 1'b0;
      jpeg <= 1'b0;
      mcu_narrow <= 1'b0;
      mcu_tall <= 1'b0;
      chroma_none <= 1'b0;
      chroma_full <= 1'b0;
    end else if (clear) begin
      tiled_enable <= 1'b0;
      raster_enable <= 1'b0;
      interlaced <= 1'b0;
      field_pic <= 1'b0;
      bottom_field <= 1'b0;
      mbaff <= 1'b0;
      mpeg2 <= 1'b0;
      jpeg <= 1'b0;
      mcu_narrow <= 1'b0;
      mcu_tall <= 1'b0;
      chroma_none <= 1'b0;
      chroma_full <= 1'b0;
    end else if (pic_start) begin
      tiled_enable <= (pic_cfg.standard != STD_JPEG) &&
          ((pic_cfg.out_fmt == OUT_TILED) || pic_cfg.is_reference);
      raster_enable <= (pic_cfg.standard == STD_JPEG) || (pic_cfg.out_fmt == OUT_NV12);
      interlaced <= (pic_cfg.standard != STD_JPEG) && pic_cfg.interlaced;
      field_pic <= (pic_cfg.standard != STD_JPEG) &&
          ((pic_cfg.structure == PIC_TOP) || (pic_cfg.structure == PIC_BOTTOM));
      bottom_field <= (pic_cfg.structure == PIC_BOTTOM);
      mbaff <= (pic_cfg.structure == PIC_MBAFF) && (pic_cfg.standard != STD_JPEG);
      mpeg2 <= (pic_cfg.standard == STD_MPEG2);
      jpeg <= (pic_cfg.standard == STD_JPEG);
      mcu_narrow <= (pic_cfg.standard == STD_JPEG) &&
          ((pic_cfg.chroma == CHROMA_MONO) || (pic_cfg.chroma == CHROMA_444));
      mcu_tall <= (pic_cfg.standard == STD_JPEG) && (pic_cfg.chroma == CHROMA_420);
      chroma_none <= (pic_cfg.standard == STD_JPEG) && (pic_cfg.chroma == CHROMA_MONO);
      chroma_full <= (pic_cfg.standard == STD_JPEG) && (pic_cfg.chroma == CHROMA_444);
    end
  end

  // a raster column is 16 luma samples wide, so two 8-wide MCUs share one. The even MCU
  // fills the left half of the luma rows and the first chroma beat of each 4:4:4 row, and
  // the odd one, or an even one at the row end, completes the column.
  assign column_full = !mcu_narrow || buf_mb_x[0] || buf_row_end;
  assign mcu_chroma_entry = mcu_tall ? 6'(TALL_MCU_ROWS) : 6'(MCU_ROWS);

  assign pic_rows = field_pic ? (pic_cfg.height_mbs >> 1) : pic_cfg.height_mbs;
  assign row_luma_bytes = ADDR_W'(pic_cfg.width_mbs) << $clog2(DPB_LUMA_MB_BYTES);
  assign row_chroma_bytes = ADDR_W'(pic_cfg.width_mbs) << $clog2(DPB_CHROMA_MB_BYTES);

  assign snap_ready = (state == ST_EMPTY);

  // buffer
  always_ff @(posedge clk) begin
    if (snap_valid && snap_ready) begin
      if (mcu_narrow && snap_mb_x[0]) begin
        for (int r = 0; r < MCU_ROWS; r++) begin
          for (int c = 0; c < 8; c++) begin
            buf_luma[ABOVE_ROWS+r][8+c] <= snap_luma[ABOVE_ROWS+r][c];
          end
        end
      end else begin
        buf_luma <= snap_luma;
      end
      buf_cb <= snap_cb;
      buf_cr <= snap_cr;
      buf_record <= snap_record;
      buf_record_top <= snap_record_top;
      buf_mb_x <= snap_mb_x;
      buf_mb_y <= snap_mb_y;
      buf_row_end <= snap_row_end;
      // nothing filters an mpeg-2 macroblock after it arrives, so it writes all its own rows and
      // none above, as the last row does
      buf_above <= snap_above && !mpeg2;
      buf_last_row <= (MB_DIM_W'(snap_mb_y) == pic_rows - MB_DIM_W'(1)) || mpeg2;
      buf_last_in_pic <= snap_last_in_pic;
    end else if (patch_valid && mbaff) begin
      for (int r = 0; r < 32; r++) begin
        for (int c = 0; c < 4; c++) begin
          buf_luma[PAIR_ABOVE_ROWS+r][12+c] <= patch_luma[r][c];
        end
      end
      for (int r = 0; r < 16; r++) begin
        for (int c = 0; c < 4; c++) begin
          buf_cb[ABOVE_ROWS+r][4+c] <= patch_cb[r][c];
          buf_cr[ABOVE_ROWS+r][4+c] <= patch_cr[r][c];
        end
      end
    end else if (patch_valid) begin
      for (int r = 0; r < 16; r++) begin
        for (int c = 0; c < 4; c++) begin
          buf_luma[ABOVE_ROWS+r][12+c] <= patch_luma[r][c];
        end
      end
      for (int r = 0; r < 8; r++) begin
        for (int c = 0; c < 4; c++) begin
          buf_cb[ABOVE_ROWS+r][4+c] <= patch_cb[r][c];
          buf_cr[ABOVE_ROWS+r][4+c] <= patch_cr[r][c];
        end
      end
    end
  end

  // part geometry
  always_comb begin
    part_chroma = (part >= PART_CHROMA_ABOVE);
    part_above = (part == PART_LUMA_ABOVE) || (part == PART_CHROMA_ABOVE);
    part_bottom = (part == PART_LUMA_BOTTOM) || (part == PART_CHROMA_BOTTOM);
    part_valid  = (!part_above || buf_above) && (!part_bottom || mbaff) && (part <= PART_CHROMA_BOTTOM);
    unique case (part)
      PART_LUMA_ABOVE: begin
        part_first_row = mbaff ? 4'd8 : 4'd12;
        part_rows = mbaff ? 5'd8 : 5'd4;
      end
      PART_LUMA: begin
        part_first_row = 4'd0;
        part_rows = (buf_last_row || mbaff) ? 5'd16 : 5'd12;
      end
      PART_LUMA_BOTTOM: begin
        part_first_row = 4'd0;
        part_rows = buf_last_row ? 5'd16 : 5'd8;
      end
      PART_CHROMA_ABOVE: begin
        part_first_row = 4'd4;
        part_rows = 5'd4;
      end
      PART_CHROMA: begin
        part_first_row = 4'd0;
        part_rows = (buf_last_row || mbaff) ? 5'd8 : 5'd4;
      end
      default: begin
        part_first_row = 4'd0;
        part_rows = buf_last_row ? 5'd8 : 5'd4;
      end
    endcase
    if (field_pic) begin
      part_halves = (part == PART_LUMA) || ((part == PART_CHROMA) && buf_last_row);
      if ((part == PART_LUMA) && (!half || buf_last_row)) begin
        part_last_beat = 4'd7;
      end else begin
        part_last_beat = 4'd3;
      end
    end else if (interlaced) begin
      part_halves = 1'b1;
      part_last_beat = 4'((part_rows >> 1) - 5'd1);
    end else begin
      part_halves = 1'b0;
      part_last_beat = 4'(part_rows - 5'd1);
    end
    // an MCU writes its own rows only, at most 16 luma and 8 chroma rows
    if (jpeg) begin
      part_valid = ((part == PART_LUMA) && column_full) || ((part == PART_CHROMA) && !chroma_none);
      part_first_row = 4'd0;
      part_rows = ((part == PART_LUMA) && mcu_tall) ? 5'(TALL_MCU_ROWS) : 5'(MCU_ROWS);
      part_halves = 1'b0;
      part_last_beat = 4'(part_rows - 5'd1);
    end
  end

  // row of the tile for this beat, and its slot in the tile
  always_comb begin
    // a field macroblock row splits at its eighth luma and fourth chroma row between two
    // frame macroblocks, and only the slots of its own parity are written
    if (field_pic) begin
      row  = part_first_row + {half && !part_chroma, half && part_chroma, 2'b00} + beat;
      slot = part_chroma ? {1'b0, bottom_field, row[1:0]} : {bottom_field, row[2:0]};
    end else if (interlaced) begin
      row  = part_first_row + {3'b0, half} + {beat[2:0], 1'b0};
      slot = part_chroma ? {1'b0, half, row[2:1]} : {half, row[3:1]};
    end else begin
      row  = part_first_row + beat;
      slot = row;
    end
    // buffer rows: the rows above, then the top and the bottom macroblock of a pair
    unique case (part)
      PART_LUMA_ABOVE: buf_row = 6'(row) - (mbaff ? 6'd8 : 6'd12);
      PART_LUMA: buf_row = (mbaff ? 6'(PAIR_ABOVE_ROWS) : 6'(ABOVE_ROWS)) + 6'(row);
      PART_LUMA_BOTTOM: buf_row = 6'(PAIR_ABOVE_ROWS + 16) + 6'(row);
      PART_CHROMA_ABOVE: buf_row = 6'(row) - 6'd4;
      PART_CHROMA: buf_row = 6'(ABOVE_ROWS) + 6'(row);
      default: buf_row = 6'(ABOVE_ROWS + 8) + 6'(row);
    endcase
    if (part_chroma) begin
      for (int c = 0; c < 8; c++) begin
        row_data[16*c+:PIX_W] = buf_cb[5'(buf_row)][c];
        row_data[16*c+PIX_W+:PIX_W] = buf_cr[5'(buf_row)][c];
      end
    end else begin
      row_data = buf_luma[buf_row];
    end
  end

  assign last_beat = (beat == part_last_beat);

  // one beat per cycle, held while the tiled write path is stalled
  assign tile_valid = (state == ST_BUSY) && job_started && !parts_done && part_valid && tiled_enable;
  assign step = (state == ST_BUSY) && job_started && !parts_done &&
      (!part_valid || !tiled_enable || tile_ready);
  assign tile_data = row_data;
  assign tile_last = last_beat;

  always_comb begin
    logic [ADDR_W-1:0] base;
    if (part_above) begin
      base = part_chroma ? tile_chroma_above : tile_luma_above;
    end else if ((field_pic && half) || part_bottom) begin
      base = part_chroma ? tile_chroma_below : tile_luma_below;
    end else begin
      base = part_chroma ? tile_chroma_base : tile_luma_base;
    end
    tile_addr = base + ADDR_W'({slot, 4'b0000});
  end

  assign fill_valid = step && part_valid && raster_enable;

  // chroma entries follow the 20 luma rows of a macroblock, the 40 of a pair or the 8 or 16 of
  // an MCU. A 4:4:4 chroma row takes two entries, the even and the odd MCU's pairs.
  always_comb begin
    if (jpeg && part_chroma) begin
      fill_entry = mcu_chroma_entry + (chroma_full ? 6'({row, buf_mb_x[0]}) : 6'(row));
    end else if (jpeg) begin
      fill_entry = 6'(row);
    end else if (part_chroma) begin
      fill_entry = (mbaff ? 6'(2 * CHROMA_ENTRY) : 6'(CHROMA_ENTRY)) + buf_row;
    end else begin
      fill_entry = buf_row;
    end
  end
  assign fill_data = row_data;

  // sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_EMPTY;
      job_started <= 1'b0;
      nbr_pending <= '0;
      parts_done <= 1'b0;
      part <= '0;
      half <= 1'b0;
      beat <= '0;
    end else if (clear) begin
      state <= ST_EMPTY;
      job_started <= 1'b0;
      nbr_pending <= '0;
      parts_done <= 1'b0;
      part <= '0;
      half <= 1'b0;
      beat <= '0;
    end else begin
      unique case (state)
        ST_EMPTY: begin
          if (snap_valid) begin
            state <= (snap_row_end || jpeg || mpeg2) ? ST_BUSY : ST_WAIT_PATCH;
          end
        end
        ST_WAIT_PATCH: begin
          if (patch_valid) begin
            state <= ST_BUSY;
          end
        end
        default: begin
          // a column of the raster gather buffer must be free before the first fill
          if (!job_started) begin
            if (col_ready || !raster_enable) begin
              job_started <= 1'b1;
              nbr_pending <= (jpeg || mpeg2) ? 2'd0 : (mbaff ? 2'd2 : 2'd1);
              parts_done <= 1'b0;
              part <= '0;
              half <= 1'b0;
              beat <= '0;
            end
          end else begin
            if (nbr_wr_valid && nbr_wr_ready) begin
              nbr_pending <= nbr_pending - 2'd1;
            end
            if (step) begin
              if (!part_valid || last_beat) begin
                beat <= '0;
                if (!part_valid || !part_halves || half) begin
                  half <= 1'b0;
                  part <= part + 3'd1;
                  parts_done <= (part == PART_CHROMA_BOTTOM);
                end else begin
                  half <= 1'b1;
                end
              end else begin
                beat <= beat + 4'd1;
              end
            end
            if (parts_done && (nbr_pending == '0)) begin
              state <= ST_EMPTY;
              job_started <= 1'b0;
            end
          end
        end
      endcase
    end
  end

  assign job_done = (state == ST_BUSY) && job_started && parts_done && (nbr_pending == '0);
  assign job_last_in_pic = buf_last_in_pic;

  // tile addresses of the macroblock and of the ones above and below, one macroblock
  // further per job and past the second frame row at the end of a field row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_luma_base    <= '0;
      tile_chroma_base  <= '0;
      tile_luma_above   <= '0;
      tile_chroma_above <= '0;
      tile_luma_below   <= '0;
      tile_chroma_below <= '0;
    end else if (clear) begin
      tile_luma_base    <= '0;
      tile_chroma_base  <= '0;
      tile_luma_above   <= '0;
      tile_chroma_above <= '0;
      tile_luma_below   <= '0;
      tile_chroma_below <= '0;
    end else if (pic_start) begin
      tile_luma_base    <= pic_cfg.target.luma;
      tile_chroma_base  <= pic_cfg.target.chroma;
      tile_luma_above   <= pic_cfg.target.luma - row_luma_bytes;
      tile_chroma_above <= pic_cfg.target.chroma - row_chroma_bytes;
      tile_luma_below   <= pic_cfg.target.luma + row_luma_bytes;
      tile_chroma_below <= pic_cfg.target.chroma + row_chroma_bytes;
    end else if (job_done) begin
      if ((field_pic || mbaff) && buf_row_end) begin
        tile_luma_base    <= tile_luma_base + row_luma_skip;
        tile_chroma_base  <= tile_chroma_base + row_chroma_skip;
        tile_luma_above   <= tile_luma_above + row_luma_skip;
        tile_chroma_above <= tile_chroma_above + row_chroma_skip;
        tile_luma_below   <= tile_luma_below + row_luma_skip;
        tile_chroma_below <= tile_chroma_below + row_chroma_skip;
      end else begin
        tile_luma_base    <= tile_luma_base + ADDR_W'(DPB_LUMA_MB_BYTES);
        tile_chroma_base  <= tile_chroma_base + ADDR_W'(DPB_CHROMA_MB_BYTES);
        tile_luma_above   <= tile_luma_above + ADDR_W'(DPB_LUMA_MB_BYTES);
        tile_chroma_above <= tile_chroma_above + ADDR_W'(DPB_CHROMA_MB_BYTES);
        tile_luma_below   <= tile_luma_below + ADDR_W'(DPB_LUMA_MB_BYTES);
        tile_chroma_below <= tile_chroma_below + ADDR_W'(DPB_CHROMA_MB_BYTES);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pic_start) begin
      row_luma_skip   <= row_luma_bytes + ADDR_W'(DPB_LUMA_MB_BYTES);
      row_chroma_skip <= row_chroma_bytes + ADDR_W'(DPB_CHROMA_MB_BYTES);
    end
  end

  // filtered-row record
  // an MBAFF pair writes the record of its top and then of its bottom macroblock, both with
  // rows 24 to 31 and chroma rows 12 to 15 of the pair
  assign nbr_wr_valid = (state == ST_BUSY) && job_started && (nbr_pending != '0);

  always_comb begin
    nbr_wr = (mbaff && (nbr_pending == 2'd2)) ? buf_record_top : buf_record;
    for (int r = 0; r < 4; r++) begin
      nbr_wr.luma[r]   = mbaff ? buf_luma[32+r] : '0;
      nbr_wr.luma[4+r] = mbaff ? buf_luma[36+r] : buf_luma[16+r];
      for (int c = 0; c < 8; c++) begin
        nbr_wr.chroma[r][2*c]   = mbaff ? buf_cb[16+r][c] : buf_cb[8+r][c];
        nbr_wr.chroma[r][2*c+1] = mbaff ? buf_cr[16+r][c] : buf_cr[8+r][c];
      end
    end
  end

  // column complete toward the raster writer
  assign col_done = job_done && raster_enable && column_full;
  assign col_mb_x = mcu_narrow ? (buf_mb_x >> 1) : buf_mb_x;
  assign col_mb_y = buf_mb_y;
  assign col_above = buf_above;
  assign col_row_end = buf_row_end;
  assign col_last_row = buf_last_row;

  assign idle = (state == ST_EMPTY);

endmodule
