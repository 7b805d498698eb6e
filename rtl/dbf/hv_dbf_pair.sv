module hv_dbf_pair
  import hv_pkg::*;
(
    input  logic                         clk,
    // macroblock being filtered: field pair, bottom macroblock
    input  logic                         field,
    input  logic                         bottom,
    // rows above from the bundle, kept for the pair in MBAFF frames
    input  logic                         load_above,
    input  logic [ 7:0][15:0][PIX_W-1:0] bundle_luma,
    input  logic [ 3:0][15:0][PIX_W-1:0] bundle_chroma,
    // rows above and left columns in the rows of the macroblock
    output logic [ 7:0][15:0][PIX_W-1:0] above_luma,
    output logic [ 3:0][ 7:0][PIX_W-1:0] above_cb,
    output logic [ 3:0][ 7:0][PIX_W-1:0] above_cr,
    output logic [15:0][ 3:0][PIX_W-1:0] left_luma,
    output logic [ 7:0][ 3:0][PIX_W-1:0] left_cb,
    output logic [ 7:0][ 3:0][PIX_W-1:0] left_cr,
    // filtered macroblock back into the pair
    input  logic                         scatter,
    input  logic [23:0][19:0][PIX_W-1:0] work_luma,
    input  logic [11:0][11:0][PIX_W-1:0] work_cb,
    input  logic [11:0][11:0][PIX_W-1:0] work_cr,
    // right columns of the pair become the left columns of the next one
    input  logic                         shift,
    output logic [39:0][15:0][PIX_W-1:0] snap_luma,
    output logic [19:0][ 7:0][PIX_W-1:0] snap_cb,
    output logic [19:0][ 7:0][PIX_W-1:0] snap_cr,
    output logic [31:0][ 3:0][PIX_W-1:0] patch_luma,
    output logic [15:0][ 3:0][PIX_W-1:0] patch_cb,
    output logic [15:0][ 3:0][PIX_W-1:0] patch_cr
);

  // rows 24 to 31 and chroma rows 12 to 15 of the pair above, in picture order
  logic [ 7:0][15:0][PIX_W-1:0] store_luma;
  logic [ 3:0][ 7:0][PIX_W-1:0] store_cb;
  logic [ 3:0][ 7:0][PIX_W-1:0] store_cr;
  // the pair and the right columns of the pair to its left, in picture order
  logic [31:0][15:0][PIX_W-1:0] pair_luma;
  logic [15:0][ 7:0][PIX_W-1:0] pair_cb;
  logic [15:0][ 7:0][PIX_W-1:0] pair_cr;
  logic [31:0][ 3:0][PIX_W-1:0] left_store_luma;
  logic [15:0][ 3:0][PIX_W-1:0] left_store_cb;
  logic [15:0][ 3:0][PIX_W-1:0] left_store_cr;

  logic [ 7:0][15:0][PIX_W-1:0] source_luma;
  logic [ 3:0][ 7:0][PIX_W-1:0] source_cb;
  logic [ 3:0][ 7:0][PIX_W-1:0] source_cr;

  // pair row of row y of the macroblock
  function automatic logic [4:0] luma_row(input logic field_mb, input logic bottom_mb,
                                          input logic [3:0] y);
    return field_mb ? {y, bottom_mb} : {bottom_mb, y};
  endfunction

  function automatic logic [3:0] chroma_row(input logic field_mb, input logic bottom_mb,
                                            input logic [2:0] y);
    return field_mb ? {y, bottom_mb} : {bottom_mb, y};
  endfunction

  // Rows above come from the bundle for a top macroblock, from the top macroblock for the
  // bottom one of a frame pair, and from the kept rows for the bottom one of a field pair.
  always_comb begin
    for (int row = 0; row < 8; row++) begin
      for (int col = 0; col < 16; col++) begin
        if (!bottom) begin
          source_luma[row][col] = bundle_luma[row][col];
        end else if (field) begin
          source_luma[row][col] = store_luma[row][col];
        end else begin
          source_luma[row][col] = pair_luma[8+row][col];
        end
      end
    end
    for (int row = 0; row < 4; row++) begin
      for (int col = 0; col < 8; col++) begin
        if (!bottom) begin
          source_cb[row][col] = bundle_chroma[row][2*col];
          source_cr[row][col] = bundle_chroma[row][2*col+1];
        end else if (field) begin
          source_cb[row][col] = store_cb[row][col];
          source_cr[row][col] = store_cr[row][col];
        end else begin
          source_cb[row][col] = pair_cb[4+row][col];
          source_cr[row][col] = pair_cr[4+row][col];
        end
      end
    end
  end

  // a field macroblock sees the rows of its parity as its last rows above
  always_comb begin
    for (int row = 0; row < 8; row++) begin
      if (field && row >= 4) begin
        above_luma[row] = source_luma[{row[1:0], bottom}];
      end else begin
        above_luma[row] = source_luma[row];
      end
    end
    for (int row = 0; row < 4; row++) begin
      if (field && row >= 2) begin
        above_cb[row] = source_cb[{row[0], bottom}];
        above_cr[row] = source_cr[{row[0], bottom}];
      end else begin
        above_cb[row] = source_cb[row];
        above_cr[row] = source_cr[row];
      end
    end
    for (int row = 0; row < 16; row++) begin
      left_luma[row] = left_store_luma[luma_row(field, bottom, 4'(row))];
    end
    for (int row = 0; row < 8; row++) begin
      left_cb[row] = left_store_cb[chroma_row(field, bottom, 3'(row))];
      left_cr[row] = left_store_cr[chroma_row(field, bottom, 3'(row))];
    end
  end

  always_ff @(posedge clk) begin
    if (load_above) begin
      store_luma <= bundle_luma;
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < 8; col++) begin
          store_cb[row][col] <= bundle_chroma[row][2*col];
          store_cr[row][col] <= bundle_chroma[row][2*col+1];
        end
      end
    end

    // the macroblock, its left columns and the rows above that its top edge changed
    if (scatter) begin
      for (int row = 0; row < 16; row++) begin
        for (int col = 0; col < 16; col++) begin
          pair_luma[luma_row(field, bottom, 4'(row))][col] <= work_luma[8+row][4+col];
        end
        for (int col = 0; col < 4; col++) begin
          left_store_luma[luma_row(field, bottom, 4'(row))][col] <= work_luma[8+row][col];
        end
      end
      for (int row = 0; row < 8; row++) begin
        for (int col = 0; col < 8; col++) begin
          pair_cb[chroma_row(field, bottom, 3'(row))][col] <= work_cb[4+row][4+col];
          pair_cr[chroma_row(field, bottom, 3'(row))][col] <= work_cr[4+row][4+col];
        end
        for (int col = 0; col < 4; col++) begin
          left_store_cb[chroma_row(field, bottom, 3'(row))][col] <= work_cb[4+row][col];
          left_store_cr[chroma_row(field, bottom, 3'(row))][col] <= work_cr[4+row][col];
        end
      end
      if (field) begin
        for (int row = 0; row < 4; row++) begin
          for (int col = 0; col < 16; col++) begin
            store_luma[{row[1:0], bottom}][col] <= work_luma[4+row][4+col];
          end
        end
        for (int row = 0; row < 2; row++) begin
          for (int col = 0; col < 8; col++) begin
            store_cb[{row[0], bottom}][col] <= work_cb[2+row][4+col];
            store_cr[{row[0], bottom}][col] <= work_cr[2+row][4+col];
          end
        end
      end else if (!bottom) begin
        for (int row = 0; row < 8; row++) begin
          for (int col = 0; col < 16; col++) begin
            store_luma[row][col] <= work_luma[row][4+col];
          end
        end
        for (int row = 0; row < 4; row++) begin
          for (int col = 0; col < 8; col++) begin
            store_cb[row][col] <= work_cb[row][4+col];
            store_cr[row][col] <= work_cr[row][4+col];
          end
        end
      end else begin
        for (int row = 0; row < 4; row++) begin
          for (int col = 0; col < 16; col++) begin
            pair_luma[12+row][col] <= work_luma[4+row][4+col];
          end
          for (int col = 0; col < 8; col++) begin
            pair_cb[4+row][col] <= work_cb[row][4+col];
            pair_cr[4+row][col] <= work_cr[row][4+col];
          end
        end
      end
    end

    if (shift) begin
      for (int row = 0; row < 32; row++) begin
        for (int col = 0; col < 4; col++) begin
          left_store_luma[row][col] <= pair_luma[row][12+col];
        end
      end
      for (int row = 0; row < 16; row++) begin
        for (int col = 0; col < 4; col++) begin
          left_store_cb[row][col] <= pair_cb[row][4+col];
          left_store_cr[row][col] <= pair_cr[row][4+col];
        end
      end
    end
  end

  // snapshot of the pair with the rows above, and the final columns of the pair to the left
  always_comb begin
    for (int row = 0; row < 8; row++) begin
      snap_luma[row] = store_luma[row];
    end
    for (int row = 0; row < 32; row++) begin
      snap_luma[8+row] = pair_luma[row];
    end
    for (int row = 0; row < 4; row++) begin
      snap_cb[row] = store_cb[row];
      snap_cr[row] = store_cr[row];
    end
    for (int row = 0; row < 16; row++) begin
      snap_cb[4+row] = pair_cb[row];
      snap_cr[4+row] = pair_cr[row];
    end
  end

  assign patch_luma = left_store_luma;
  assign patch_cb   = left_store_cb;
  assign patch_cr   = left_store_cr;

endmodule
