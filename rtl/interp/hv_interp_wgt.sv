module hv_interp_wgt
  import hv_pkg::*;
  import hv_interp_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            clear,
    input  logic                            vfilt_valid_s5,
    // the hold RAM is addressed one stage early, from the plane and row only
    /* verilator lint_off UNUSEDSIGNAL */
    input  row_tag_t                        vfilt_tag_s5,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            vfilt_valid_s6,
    input  row_tag_t                        vfilt_tag_s6,
    input  logic     [LANES-1:0][PIX_W-1:0] vfilt_pred_s6,
    output logic                            wgt_valid_s9,
    output row_tag_t                        wgt_tag_s9,
    output logic     [LANES-1:0][PIX_W-1:0] wgt_pix_s9,
    output logic                            wgt_busy
);

  function automatic logic [HOLD_ADDR_W-1:0] hold_addr(input logic chroma, input logic [3:0] row);
    return chroma ? HOLD_ADDR_W'(CHROMA_ROW_BASE) + HOLD_ADDR_W'(row) : HOLD_ADDR_W'(row);
  endfunction

  // list 0 rows of a bi-predicted partition wait here for list 1
  logic                              hold_rd_en;
  logic                              hold_wr_en;
  logic [LANES*PIX_W-1:0]            hold_rd_data;
  logic [      LANES-1:0][PIX_W-1:0] hold_pix;

  assign hold_rd_en = vfilt_valid_s5 && vfilt_tag_s5.pass == PASS_COMBINE;
  assign hold_wr_en = vfilt_valid_s6 && vfilt_tag_s6.pass == PASS_HOLD;
  assign hold_pix   = hold_rd_data;

  hv_ram_1r1w #(
      .WIDTH(LANES * PIX_W),
      .DEPTH(MB_ROWS)
  ) u_hold_ram (
      .clk(clk),
      .wr_en(hold_wr_en),
      .wr_addr(hold_addr(vfilt_tag_s6.chroma, vfilt_tag_s6.row)),
      .wr_data(vfilt_pred_s6),
      .rd_en(hold_rd_en),
      .rd_addr(hold_addr(vfilt_tag_s5.chroma, vfilt_tag_s5.row)),
      .rd_data(hold_rd_data)
  );

  // products, lanes 0 to 7 take the first weight set and lanes 8 to 15 the second
  logic                             valid_s7;
  logic                             valid_s8;
  logic                             valid_s9;
  row_tag_t                         tag_s7;
  logic     [LANES-1:0][PROD_W-1:0] prod_hold_s7;
  logic     [LANES-1:0][PROD_W-1:0] prod_cur_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
      valid_s9 <= 1'b0;
    end else if (clear) begin
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
      valid_s9 <= 1'b0;
    end else begin
      valid_s7 <= vfilt_valid_s6 && vfilt_tag_s6.pass != PASS_HOLD;
      valid_s8 <= valid_s7;
      valid_s9 <= valid_s8;
    end
  end

  logic [LANES-1:0][PROD_W-1:0] prod_hold_s6;
  logic [LANES-1:0][PROD_W-1:0] prod_cur_s6;

  always_comb begin
    for (int x = 0; x < LANES; x++) begin
      logic signed [PROD_W-1:0] held;
      logic signed [PROD_W-1:0] current;
      held = (vfilt_tag_s6.pass == PASS_COMBINE) ? PROD_W'(hold_pix[x]) : '0;
      current = PROD_W'(vfilt_pred_s6[x]);
      prod_hold_s6[x] = held * PROD_W'(vfilt_tag_s6.wgt[x/PAIRS].weight_hold);
      prod_cur_s6[x] = current * PROD_W'(vfilt_tag_s6.wgt[x/PAIRS].weight_cur);
    end
  end

  always_ff @(posedge clk) begin
    if (vfilt_valid_s6 && vfilt_tag_s6.pass != PASS_HOLD) begin
      tag_s7 <= vfilt_tag_s6;
      prod_hold_s7 <= prod_hold_s6;
      prod_cur_s7 <= prod_cur_s6;
    end
  end

  // sum with the rounding term
  row_tag_t                        tag_s8;
  logic     [LANES-1:0][SUM_W-1:0] sum_s7;
  logic     [LANES-1:0][SUM_W-1:0] sum_s8;

  always_comb begin
    for (int x = 0; x < LANES; x++) begin
      logic [SHIFT_W-1:0] shift;
      logic [  SUM_W-1:0] round;
      shift = tag_s7.wgt[x/PAIRS].shift;
      round = (shift == '0) ? '0 : SUM_W'(1) << (shift - 1'b1);
      sum_s7[x] = SUM_W'(signed'(prod_hold_s7[x])) + SUM_W'(signed'(prod_cur_s7[x])) + round;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s7) begin
      tag_s8 <= tag_s7;
      sum_s8 <= sum_s7;
    end
  end

  // shift, offset and clip
  logic [LANES-1:0][PIX_W-1:0] pix_s8;

  assign wgt_valid_s9 = valid_s9;
  assign wgt_busy = valid_s7 || valid_s8 || valid_s9;

  always_comb begin
    for (int x = 0; x < LANES; x++) begin
      logic signed [SUM_W-1:0] scaled;
      logic signed [SUM_W-1:0] value;
      scaled = signed'(sum_s8[x]) >>> tag_s8.wgt[x/PAIRS].shift;
      value  = scaled + SUM_W'(tag_s8.wgt[x/PAIRS].offset);
      if (value < 0) begin
        pix_s8[x] = '0;
      end else if (value > 255) begin
        pix_s8[x] = '1;
      end else begin
        pix_s8[x] = PIX_W'(value);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s8) begin
      wgt_tag_s9 <= tag_s8;
      wgt_pix_s9 <= pix_s8;
    end
  end

endmodule
