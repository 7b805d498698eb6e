module hv_dbf_work
  import hv_pkg::*;
(
    input  logic                              clk,
    // rows above the macroblock
    input  logic                              load_above,
    input  logic [ 3:0][     15:0][PIX_W-1:0] above_luma,
    input  logic [ 3:0][     15:0][PIX_W-1:0] above_chroma,
    // blocks of the macroblock
    input  logic                              load_write,
    input  logic [ 4:0]                       load_blk,
    input  logic [15:0][PIX_W-1:0]            load_data,
    // samples across one edge segment
    input  logic [ 1:0]                       rd_comp,
    input  logic                              rd_horizontal,
    input  logic [ 1:0]                       rd_edge,
    input  logic [ 1:0]                       rd_seg,
    output logic [ 3:0][      7:0][PIX_W-1:0] rd_pix,
    // filtered samples of one segment
    input  logic                              wb_valid,
    input  logic [ 1:0]                       wb_comp,
    input  logic                              wb_horizontal,
    input  logic [ 1:0]                       wb_edge,
    input  logic [ 1:0]                       wb_seg,
    input  logic [ 3:0][      7:0][PIX_W-1:0] wb_pix,
    // right columns move to the left columns for the next macroblock
    input  logic                              shift,
    output logic [19:0][     15:0][PIX_W-1:0] snap_luma,
    output logic [11:0][      7:0][PIX_W-1:0] snap_cb,
    output logic [11:0][      7:0][PIX_W-1:0] snap_cr,
    output logic [15:0][      3:0][PIX_W-1:0] patch_luma,
    output logic [ 7:0][      3:0][PIX_W-1:0] patch_cb,
    output logic [ 7:0][      3:0][PIX_W-1:0] patch_cr
);

  // work areas hold 4 rows above and 4 columns left of the macroblock
  localparam int unsigned LUMA_EXT = 20;
  localparam int unsigned CHROMA_EXT = 12;
  localparam int unsigned EXT = 4;

  localparam logic [1:0] COMP_CB = 2'd1;
  localparam logic [1:0] COMP_CR = 2'd2;

  logic [  LUMA_EXT-1:0][  LUMA_EXT-1:0][PIX_W-1:0] luma_work;
  logic [CHROMA_EXT-1:0][CHROMA_EXT-1:0][PIX_W-1:0] cb_work;
  logic [CHROMA_EXT-1:0][CHROMA_EXT-1:0][PIX_W-1:0] cr_work;

  // segment read
  always_comb begin
    for (int line = 0; line < 4; line++) begin
      for (int sample = 0; sample < 8; sample ++) begin
        logic [4:0] across;
        logic [4:0] along;
        across = 5'({rd_edge, 2'b00}) + 5'(sample);
        along  = 5'(EXT) + 5'({rd_seg, 2'b00}) + 5'(line);
        unique case (rd_comp)
          COMP_CB: begin
            rd_pix[line][sample] = rd_horizontal ? cb_work[4'(across)][4'(along)] :
                cb_work[4'(along)][4'(across)];
          end
          COMP_CR: begin
            rd_pix[line][sample] = rd_horizontal ? cr_work[4'(across)][4'(along)] :
                cr_work[4'(along)][4'(across)];
          end
          default: begin
            rd_pix[line][sample] = rd_horizontal ? luma_work[across][along] : luma_work[along][across];
          end
        endcase
      end
    end
  end

  // load, write-back and shift of the left columns
  always_ff @(posedge clk) begin
    if (load_above) begin
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 16; col++) begin
          luma_work[row][EXT+col] <= above_luma[row][col];
        end
        for (int col = 0; col < 8; col++) begin
          cb_work[row][EXT+col] <= above_chroma[row][2*col];
          cr_work[row][EXT+col] <= above_chroma[row][2*col+1];
        end
      end
    end

    if (load_write) begin
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 4; col++) begin
          logic [PIX_W-1:0] value;
          value = load_data[4*row+col];
          if (load_blk < 5'(BLK_CB)) begin
            luma_work[EXT+4*{load_blk[3], load_blk[1]}+row][EXT+4*{load_blk[2], load_blk[0]}+col] <= value;
          end else if (load_blk < 5'(BLK_CR)) begin
            cb_work[EXT+4*load_blk[1]+row][EXT+4*load_blk[0]+col] <= value;
          end else begin
            cr_work[EXT+4*load_blk[1]+row][EXT+4*load_blk[0]+col] <= value;
          end
        end
      end
    end

    if (wb_valid) begin
      for (int line = 0; line < 4; line++) begin
        for (int sample = 1; sample < 7; sample ++) begin
          logic [4:0] across;
          logic [4:0] along;
          across = 5'({wb_edge, 2'b00}) + 5'(sample);
          along  = 5'(EXT) + 5'({wb_seg, 2'b00}) + 5'(line);
          unique case (wb_comp)
            COMP_CB: begin
              if (sample == 3 || sample == 4) begin
                if (wb_horizontal) begin
                  cb_work[4'(across)][4'(along)] <= wb_pix[line][sample];
                end else begin
                  cb_work[4'(along)][4'(across)] <= wb_pix[line][sample];
                end
              end
            end
            COMP_CR: begin
              if (sample == 3 || sample == 4) begin
                if (wb_horizontal) begin
                  cr_work[4'(across)][4'(along)] <= wb_pix[line][sample];
                end else begin
                  cr_work[4'(along)][4'(across)] <= wb_pix[line][sample];
                end
              end
            end
            default: begin
              if (wb_horizontal) begin
                luma_work[across][along] <= wb_pix[line][sample];
              end else begin
                luma_work[along][across] <= wb_pix[line][sample];
              end
            end
          endcase
        end
      end
    end

    if (shift) begin
      for (int row = EXT; row < LUMA_EXT; row++) begin
        for (int col = 0; col < EXT; col++) begin
          luma_work[row][col] <= luma_work[row][16+col];
        end
      end
      for (int row = EXT; row < CHROMA_EXT; row++) begin
        for (int col = 0; col < EXT; col++) begin
          cb_work[row][col] <= cb_work[row][8+col];
          cr_work[row][col] <= cr_work[row][8+col];
        end
      end
    end
  end

  // snapshot and left-column patch
  always_comb begin
    for (int row = 0; row < LUMA_EXT; row++) begin
      for (int col = 0; col < 16; col++) begin
        snap_luma[row][col] = luma_work[row][EXT+col];
      end
    end
    for (int row = 0; row < CHROMA_EXT; row++) begin
      for (int col = 0; col < 8; col++) begin
        snap_cb[row][col] = cb_work[row][EXT+col];
        snap_cr[row][col] = cr_work[row][EXT+col];
      end
    end
    for (int row = 0; row < 16; row++) begin
      for (int col = 0; col < 4; col++) begin
        patch_luma[row][col] = luma_work[EXT+row][col];
      end
    end
    for (int row = 0; row < 8; row++) begin
      for (int col = 0; col < 4; col++) begin
        patch_cb[row][col] = cb_work[EXT+row][col];
        patch_cr[row][col] = cr_work[EXT+row][col];
      end
    end
  end

endmodule
