module hv_dbf_work
  import hv_pkg::*;
(
    input  logic                              clk,
    // rows above the macroblock, in its own frame or field rows
    input  logic                              load_above,
    input  logic [ 7:0][     15:0][PIX_W-1:0] above_luma,
    input  logic [ 3:0][      7:0][PIX_W-1:0] above_cb,
    input  logic [ 3:0][      7:0][PIX_W-1:0] above_cr,
    // columns left of the macroblock, loaded in MBAFF frames
    input  logic                              load_left,
    input  logic [15:0][      3:0][PIX_W-1:0] left_luma,
    input  logic [ 7:0][      3:0][PIX_W-1:0] left_cb,
    input  logic [ 7:0][      3:0][PIX_W-1:0] left_cr,
    // blocks of the macroblock
    input  logic                              load_write,
    input  logic [ 4:0]                       load_blk,
    input  logic [15:0][PIX_W-1:0]            load_data,
    // line order of the left edge and field steps of the top edge
    input  logic                              left_permute,
    input  logic                              top_double,
    // samples across one edge segment
    input  logic [ 1:0]                       rd_comp,
    input  logic                              rd_horizontal,
    input  logic [ 1:0]                       rd_edge,
    input  logic [ 1:0]                       rd_seg,
    input  logic                              rd_pass,
    output logic [ 3:0][      7:0][PIX_W-1:0] rd_pix,
    // filtered samples of one segment
    input  logic                              wb_valid,
    input  logic [ 1:0]                       wb_comp,
    input  logic                              wb_horizontal,
    input  logic [ 1:0]                       wb_edge,
    input  logic [ 1:0]                       wb_seg,
    input  logic                              wb_pass,
    input  logic [ 3:0][      7:0][PIX_W-1:0] wb_pix,
    // right columns move to the left columns for the next macroblock
    input  logic                              shift,
    output logic [23:0][     19:0][PIX_W-1:0] work_luma,
    output logic [11:0][     11:0][PIX_W-1:0] work_cb,
    output logic [11:0][     11:0][PIX_W-1:0] work_cr
);

  // luma holds 8 rows above and chroma 4, both 4 columns to the left
  localparam int unsigned LUMA_ROWS = 24;
  localparam int unsigned CHROMA_ROWS = 12;
  localparam int unsigned LUMA_ORIGIN = 8;
  localparam int unsigned CHROMA_ORIGIN = 4;
  localparam int unsigned EXT = 4;

  localparam logic [1:0] COMP_CB = 2'd1;
  localparam logic [1:0] COMP_CR = 2'd2;

  logic [  LUMA_ROWS-1:0][19:0][PIX_W-1:0] luma_work;
  logic [CHROMA_ROWS-1:0][11:0][PIX_W-1:0] cb_work;
  logic [CHROMA_ROWS-1:0][11:0][PIX_W-1:0] cr_work;

  // Work row of sample idx across a horizontal edge, or of line idx along a vertical one. A
  // double top edge steps two rows from q0 at row origin + pass. Chroma samples 0, 1, 6 and 7
  // are never used, and rows that would fall above the array read row 0.
  function automatic logic [4:0] seg_row(
      input logic chroma, input logic horizontal, input logic [1:0] edge_idx, input logic [1:0] seg,
      input logic pass, input logic [2:0] idx, input logic permute, input logic double);
    logic [5:0] origin;
    logic [5:0] row;
    origin = chroma ? 6'(CHROMA_ORIGIN) : 6'(LUMA_ORIGIN);
    if (horizontal) begin
      if ((edge_idx == 2'd0) && double) begin
        row = origin + 6'(pass) + {2'b00, idx, 1'b0} - 6'd8;
      end else begin
        row = origin + {2'b00, edge_idx, 2'b00} + 6'(idx) - 6'd4;
      end
    end else if ((edge_idx == 2'd0) && permute) begin
      row = chroma ? origin + {2'b00, idx, seg[0]} :
          origin + {2'b00, seg[1], 3'b000} + {2'b00, idx, seg[0]};
    end else begin
      row = origin + {2'b00, seg, 2'b00} + 6'(idx);
    end
    return row[5] ? 5'd0 : row[4:0];
  endfunction

  function automatic logic [4:0] seg_col(input logic horizontal, input logic [1:0] edge_idx,
                                         input logic [1:0] seg, input logic [1:0] line,
                                         input logic [2:0] sample);
    return horizontal ? 5'(EXT) + {1'b0, seg, line} : {1'b0, edge_idx, 2'b00} + 5'(sample);
  endfunction

  // segment read
  always_comb begin
    for (int line = 0; line < 4; line++) begin
      for (int sample = 0; sample < 8; sample ++) begin
        logic [4:0] row;
        logic [4:0] col;
        row = seg_row(
          rd_comp != 2'd0,
          rd_horizontal,
          rd_edge,
          rd_seg,
          rd_pass,
          rd_horizontal ? 3'(sample) : 3'(line),
          left_permute,
          top_double
        );
        col = seg_col(rd_horizontal, rd_edge, rd_seg, 2'(line), 3'(sample));
        unique case (rd_comp)
          COMP_CB: rd_pix[line][sample] = cb_work[4'(row)][4'(col)];
          COMP_CR: rd_pix[line][sample] = cr_work[4'(row)][4'(col)];
          default: rd_pix[line][sample] = luma_work[row][col];
        endcase
      end
    end
  end

  // loads, write-back and shift of the left columns
  always_ff @(posedge clk) begin
    if (load_above) begin
      for (int row = 0; row < 8; row++) begin
        for (int col = 0; col < 16; col++) begin
          luma_work[row][EXT+col] <= above_luma[row][col];
        end
      end
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 8; col++) begin
          cb_work[row][EXT+col] <= above_cb[row][col];
          cr_work[row][EXT+col] <= above_cr[row][col];
        end
      end
    end

    if (load_left) begin
      for (int row = 0; row < 16; row++) begin
        for (int col = 0; col < EXT; col++) begin
          luma_work[LUMA_ORIGIN+row][col] <= left_luma[row][col];
        end
      end
      for (int row = 0; row < 8; row++) begin
        for (int col = 0; col < EXT; col++) begin
          cb_work[CHROMA_ORIGIN+row][col] <= left_cb[row][col];
          cr_work[CHROMA_ORIGIN+row][col] <= left_cr[row][col];
        end
      end
    end

    if (load_write) begin
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 4; col++) begin
          logic [PIX_W-1:0] value;
          value = load_data[4*row+col];
          if (load_blk < 5'(BLK_CB)) begin
            luma_work[LUMA_ORIGIN+4*{load_blk[3], load_blk[1]}+row][EXT+4*{load_blk[2], load_blk[0]}+col] <= value;
          end else if (load_blk < 5'(BLK_CR)) begin
            cb_work[CHROMA_ORIGIN+4*load_blk[1]+row][EXT+4*load_blk[0]+col] <= value;
          end else begin
            cr_work[CHROMA_ORIGIN+4*load_blk[1]+row][EXT+4*load_blk[0]+col] <= value;
          end
        end
      end
    end

    if (wb_valid) begin
      for (int line = 0; line < 4; line++) begin
        for (int sample = 1; sample < 7; sample ++) begin
          logic [4:0] row;
          logic [4:0] col;
          row = seg_row(
            wb_comp != 2'd0,
            wb_horizontal,
            wb_edge,
            wb_seg,
            wb_pass,
            wb_horizontal ? 3'(sample) : 3'(line),
            left_permute,
            top_double
          );
          col = seg_col(wb_horizontal, wb_edge, wb_seg, 2'(line), 3'(sample));
          unique case (wb_comp)
            COMP_CB: begin
              if (sample == 3 || sample == 4) begin
                cb_work[4'(row)][4'(col)] <= wb_pix[line][sample];
              end
            end
            COMP_CR: begin
              if (sample == 3 || sample == 4) begin
                cr_work[4'(row)][4'(col)] <= wb_pix[line][sample];
              end
            end
            default: begin
              luma_work[row][col] <= wb_pix[line][sample];
            end
          endcase
        end
      end
    end

    if (shift) begin
      for (int row = LUMA_ORIGIN; row < LUMA_ROWS; row++) begin
        for (int col = 0; col < EXT; col++) begin
          luma_work[row][col] <= luma_work[row][16+col];
        end
      end
      for (int row = CHROMA_ORIGIN; row < CHROMA_ROWS; row++) begin
        for (int col = 0; col < EXT; col++) begin
          cb_work[row][col] <= cb_work[row][8+col];
          cr_work[row][col] <= cr_work[row][8+col];
        end
      end
    end
  end

  assign work_luma = luma_work;
  assign work_cb   = cb_work;
  assign work_cr   = cr_work;

endmodule
