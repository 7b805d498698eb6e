module hv_cabac_blk
  import hv_pkg::*;
  import hv_cabac_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic mb_start,
    input logic load,

    input mb_kind_e          kind,
    input logic              transform_8x8,
    input logic        [3:0] cbp_luma,
    input logic        [1:0] cbp_chroma,
    input logic              mono,
    input logic              field,
    /* verilator lint_off UNUSEDSIGNAL */
    input cabac_side_t       left,
    input cabac_side_t       above,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic       residual,
    input logic       res_wait,
    input logic       res_out,
    input logic       pcm_out,
    input logic       pcm_write,
    input logic [1:0] pcm_plane,
    input logic [5:0] pcm_index,
    input logic [7:0] raw,
    input logic       step,

    output logic                        job_valid,
    output res_job_t                    job,
    input  logic                        res_busy,
    input  logic                        res_done,
    input  logic                        res_coded,
    input  logic     [63:0][COEF_W-1:0] res_levels,
    output logic                        res_finish,

    output logic            out_finish,
    output logic      [3:0] pcm_row,
    output logic            blk_valid,
    input  logic            blk_ready,
    output coef_blk_t       blk,

    output logic [NUM_COEF_BLKS-1:0] cbf,
    output logic [NUM_COEF_BLKS-1:0] sent
);

  logic inter;
  assign inter = (kind == MB_P) || (kind == MB_B);

  // coded_block_flag ctxIdxInc of a syntax slot, an I_PCM neighbour already reads as coded
  function automatic logic [1:0] cbf_inc(input logic [4:0] slot,
                                         input logic [NUM_COEF_BLKS-1:0] flags, input logic intra);
    logic cond_a;
    logic cond_b;
    logic [3:0] b;
    logic [1:0] x;
    logic [1:0] y;
    logic [1:0] comp_base;
    logic comp;
    cond_a = intra;
    cond_b = intra;
    if (slot == 5'd0) begin
      if (left.ok) cond_a = left.luma_dc_cbf;
      if (above.ok) cond_b = above.luma_dc_cbf;
    end else if (slot <= 5'd16) begin
      b = 4'(slot - 1'b1);
      x = {b[2], b[0]};
      y = {b[3], b[1]};
      if (x != 2'd0) begin
        cond_a = flags[5'd1+5'(luma_blk_at(x-1'b1, y))];
      end else if (left.ok) begin
        cond_a = left.luma_cbf[y];
      end
      if (y != 2'd0) begin
        cond_b = flags[5'd1+5'(luma_blk_at(x, y-1'b1))];
      end else if (above.ok) begin
        cond_b = above.luma_cbf[x];
      end
    end else if (slot <= 5'd18) begin
      comp = (slot == 5'd18);
      if (left.ok) cond_a = left.chroma_dc_cbf[comp];
      if (above.ok) cond_b = above.chroma_dc_cbf[comp];
    end else begin
      comp = (slot >= 5'd23);
      comp_base = 2'(slot - (comp ? 5'd23 : 5'd19));
      x = {1'b0, comp_base[0]};
      y = {1'b0, comp_base[1]};
      if (x[0]) begin
        cond_a = flags[slot-1'b1];
      end else if (left.ok) begin
        cond_a = comp ? left.cr_ac_cbf[y[0]] : left.cb_ac_cbf[y[0]];
      end
      if (y[0]) begin
        cond_b = flags[slot-5'd2];
      end else if (above.ok) begin
        cond_b = comp ? above.cr_ac_cbf[x[0]] : above.cb_ac_cbf[x[0]];
      end
    end
    return {cond_b, cond_a};
  endfunction

  // residual blocks in syntax order, slot 0 luma DC, 1-16 luma, 17-18 chroma DC, 19-26 chroma AC
  logic [NUM_COEF_BLKS-1:0] blocks_left;
  logic [4:0] slot;
  logic [4:0] next_slot;
  logic [NUM_COEF_BLKS-1:0] blocks_coded;

  always_comb begin
    blocks_coded = '0;
    blocks_coded[0] = (kind == MB_I16X16);
    for (int quad = 0; quad < 4; quad++) begin
      if (transform_8x8) begin
        blocks_coded[1+4*quad] = cbp_luma[quad];
      end else begin
        blocks_coded[1+4*quad+:4] = {4{cbp_luma[quad]}};
      end
    end
    if (!mono) begin
      blocks_coded[17+:2] = {2{cbp_chroma != 2'd0}};
      blocks_coded[19+:8] = {8{cbp_chroma == 2'd2}};
    end
    next_slot = '0;
    for (int s = NUM_COEF_BLKS - 1; s >= 0; s--) begin
      if (blocks_left[s]) next_slot = 5'(s);
    end
  end

  always_comb begin
    job = '0;
    job.field = field;
    job.cbf_inc = cbf_inc(next_slot, cbf, !inter);
    if (next_slot == 5'd0) begin
      job.cat = CAT_LUMA_DC;
      job.max_coeff = 7'd16;
    end else if (next_slot <= 5'd16) begin
      job.cat = transform_8x8 ? CAT_LUMA_8X8 : (kind == MB_I16X16) ? CAT_LUMA_AC : CAT_LUMA_4X4;
      job.max_coeff = transform_8x8 ? 7'd64 : (kind == MB_I16X16) ? 7'd15 : 7'd16;
    end else if (next_slot <= 5'd18) begin
      job.cat = CAT_CHROMA_DC;
      job.max_coeff = 7'd4;
    end else begin
      job.cat = CAT_CHROMA_AC;
      job.max_coeff = 7'd15;
    end
  end

  // block output, one 4x4 block a cycle
  logic [1:0] out_count;
  logic [1:0] out_last;
  logic [63:0][PIX_W-1:0] strip;
  logic [4:0] pcm_blk;

  always_comb begin
    blk_valid = 1'b0;
    blk = '0;
    out_last = '0;
    if (res_out) begin
      blk_valid = res_coded;
      out_last  = transform_8x8 && slot >= 5'd1 && slot <= 5'd16 ? 2'd3 : 2'd0;
      blk.coef  = res_levels[16*out_count+:16];
      if (slot == 5'd0) begin
        blk.blk = BLK_IDX_W'(BLK_LUMA_DC);
      end else if (slot <= 5'd16) begin
        blk.blk = BLK_IDX_W'(slot - 1'b1) + BLK_IDX_W'(out_count);
      end else begin
        blk.blk = BLK_IDX_W'(slot);
      end
    end else if (pcm_out) begin
      blk_valid = 1'b1;
      out_last  = (pcm_plane == 2'd0) ? 2'd3 : 2'd1;
      for (int row = 0; row < 4; row++) begin
        for (int column = 0; column < 4; column++) begin
          blk.coef[4*row+column] = COEF_W'(strip[16*row+4*out_count+column]);
        end
      end
      blk.blk = pcm_blk;
    end
  end

  // block of the PCM strip being sent
  always_comb begin
    if (pcm_plane == 2'd0) begin
      pcm_blk = 5'(luma_blk_at(out_count, pcm_row[3:2]));
    end else begin
      pcm_blk = ((pcm_plane == 2'd1) ? 5'(BLK_CB_AC) : 5'(BLK_CR_AC)) + {3'b000, pcm_row[2], 1'b0}
          + 5'(out_count);
    end
  end
  assign out_finish = (!blk_valid || blk_ready) && (out_count == out_last);

  assign res_finish = (residual && blocks_left == '0) || (res_wait && res_done);
  assign job_valid  = residual && (blocks_left != '0) && !res_busy && step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbf <= '0;
      sent <= '0;
      blocks_left <= '0;
      slot <= '0;
      out_count <= '0;
      pcm_row <= '0;
    end else if (clear) begin
      out_count <= '0;
    end else begin
      if (mb_start) begin
        cbf <= '0;
        sent <= '0;
        pcm_row <= '0;
      end

      if (load) begin
        blocks_left <= blocks_coded;
      end
      if (job_valid) begin
        slot <= next_slot;
        blocks_left[next_slot] <= 1'b0;
      end
      if (res_wait && res_done) begin
        cbf[slot] <= res_coded;
        if (transform_8x8 && slot >= 5'd1 && slot <= 5'd16) begin
          cbf[slot+:4] <= {4{res_coded}};
        end
      end

      if (blk_valid && blk_ready) begin
        sent[blk.blk] <= 1'b1;
      end
      if ((res_out || pcm_out) && (!blk_valid || blk_ready)) begin
        out_count <= out_finish ? '0 : out_count + 1'b1;
      end
      if (pcm_out && out_finish) begin
        pcm_row <= (pcm_row == ((pcm_plane == 2'd0) ? 4'd12 : 4'd4)) ? '0 : pcm_row + 4'd4;
      end
    end
  end

  // PCM samples
  always_ff @(posedge clk) begin
    if (pcm_write) begin
      if (pcm_plane == 2'd0) begin
        strip[{pcm_index[5:4], pcm_index[3:0]}] <= raw;
      end else begin
        strip[{pcm_index[4:3], 1'b0, pcm_index[2:0]}] <= raw;
      end
    end
  end

endmodule
