module hv_dbf_edge
  import hv_pkg::*;
#(
    parameter int unsigned TAG_W = 8,
    parameter int unsigned LINES = 4
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    input  logic                             in_valid,
    input  logic [TAG_W-1:0]                 in_tag,
    input  logic                             in_chroma,
    input  logic [LINES-1:0][2:0]            in_bs,
    input  logic [      7:0]                 in_alpha,
    input  logic [      4:0]                 in_beta,
    input  logic [      2:0][4:0]            in_tc0,
    input  logic [LINES-1:0][7:0][PIX_W-1:0] in_pix,
    output logic                             out_valid,
    output logic [TAG_W-1:0]                 out_tag,
    output logic [LINES-1:0][7:0][PIX_W-1:0] out_pix
);

  // sample positions on a line across the edge
  localparam int unsigned P3 = 0;
  localparam int unsigned P2 = 1;
  localparam int unsigned P1 = 2;
  localparam int unsigned P0 = 3;
  localparam int unsigned Q0 = 4;
  localparam int unsigned Q1 = 5;
  localparam int unsigned Q2 = 6;
  localparam int unsigned Q3 = 7;

  localparam logic [2:0] BS_STRONG = 3'd4;

  typedef struct packed {
    logic [7:0][PIX_W-1:0] pix;
    logic [2:0]            bs;
    logic [4:0]            tc0;
    logic [7:0]            abs_p0q0;
    logic [7:0]            abs_p1p0;
    logic [7:0]            abs_q1q0;
    logic [7:0]            abs_p2p0;
    logic [7:0]            abs_q2q0;
    logic [8:0]            sum_p0q0;
    logic signed [9:0]     diff_q0p0;
    logic signed [9:0]     diff_p1q1;
    logic signed [10:0]    diff_p2p1;
    logic signed [10:0]    diff_q2q1;
    logic [8:0]            sum_p2q1;
    logic [8:0]            sum_q2p1;
    logic [8:0]            sum_p2p1;
    logic [8:0]            sum_q2q1;
    logic [8:0]            sum_p3p2;
    logic [8:0]            sum_q3q2;
    logic [8:0]            sum_p1q1;
    logic [8:0]            sum_p1p0;
    logic [8:0]            sum_q1q0;
  } line_s1_t;

  typedef struct packed {
    logic [7:0][PIX_W-1:0] pix;
    logic                  filter;
    logic                  strong_edge;
    logic                  side_p;
    logic                  side_q;
    logic                  strong_p;
    logic                  strong_q;
    logic [4:0]            tc0;
    logic [4:0]            tc;
    logic signed [8:0]     delta_raw;
    logic signed [9:0]     delta_p1_raw;
    logic signed [9:0]     delta_q1_raw;
    logic [PIX_W-1:0]      p0_strong;
    logic [PIX_W-1:0]      p1_strong;
    logic [PIX_W-1:0]      p2_strong;
    logic [PIX_W-1:0]      q0_strong;
    logic [PIX_W-1:0]      q1_strong;
    logic [PIX_W-1:0]      q2_strong;
    logic [PIX_W-1:0]      p0_weak;
    logic [PIX_W-1:0]      q0_weak;
  } line_s2_t;

  function automatic logic [7:0] abs_diff(input logic [PIX_W-1:0] a, input logic [PIX_W-1:0] b);
    logic signed [PIX_W:0] diff;
    diff = $signed({1'b0, a}) - $signed({1'b0, b});
    return diff[PIX_W] ? 8'(-diff) : 8'(diff);
  endfunction

  function automatic logic [PIX_W-1:0] clip_pixel(input logic signed [10:0] value);
    if (value < 0) begin
      return '0;
    end
    if (value > 11'sd255) begin
      return 8'd255;
    end
    return value[PIX_W-1:0];
  endfunction

  function automatic logic signed [9:0] clip_signed(input logic signed [9:0] value,
                                                    input logic [4:0] limit);
    logic signed [9:0] bound;
    bound = $signed({5'b0, limit});
    if (value > bound) begin
      return bound;
    end
    if (value < -bound) begin
      return -bound;
    end
    return value;
  endfunction

  line_s1_t [LINES-1:0] line_s1;
  line_s1_t [LINES-1:0] line_s1_next;
  line_s2_t [LINES-1:0] line_s2;
  line_s2_t [LINES-1:0] line_s2_next;
  logic                 valid_s1;
  logic                 valid_s2;
  logic     [TAG_W-1:0] tag_s1;
  logic     [TAG_W-1:0] tag_s2;
  logic                 chroma_s1;
  logic                 chroma_s2;
  logic     [      7:0] alpha_s1;
  logic     [      4:0] beta_s1;

  // differences and pair sums
  always_comb begin
    for (int line = 0; line < LINES; line++) begin
      logic [7:0][PIX_W-1:0] pix;
      pix = in_pix[line];
      line_s1_next[line].pix = pix;
      line_s1_next[line].bs = in_bs[line];
      line_s1_next[line].tc0 = (in_bs[line] == 3'd0 || in_bs[line] >= BS_STRONG) ? 5'd0 : in_tc0[in_bs[line][1:0]-2'd1];
      line_s1_next[line].abs_p0q0 = abs_diff(pix[P0], pix[Q0]);
      line_s1_next[line].abs_p1p0 = abs_diff(pix[P1], pix[P0]);
      line_s1_next[line].abs_q1q0 = abs_diff(pix[Q1], pix[Q0]);
      line_s1_next[line].abs_p2p0 = abs_diff(pix[P2], pix[P0]);
      line_s1_next[line].abs_q2q0 = abs_diff(pix[Q2], pix[Q0]);
      line_s1_next[line].sum_p0q0 = 9'(pix[P0]) + 9'(pix[Q0]);
      line_s1_next[line].diff_q0p0 = $signed({2'b0, pix[Q0]}) - $signed({2'b0, pix[P0]});
      line_s1_next[line].diff_p1q1 = $signed({2'b0, pix[P1]}) - $signed({2'b0, pix[Q1]});
      line_s1_next[line].diff_p2p1 = $signed({3'b0, pix[P2]}) - $signed({2'b0, pix[P1], 1'b0});
      line_s1_next[line].diff_q2q1 = $signed({3'b0, pix[Q2]}) - $signed({2'b0, pix[Q1], 1'b0});
      line_s1_next[line].sum_p2q1 = 9'(pix[P2]) + 9'(pix[Q1]);
      line_s1_next[line].sum_q2p1 = 9'(pix[Q2]) + 9'(pix[P1]);
      line_s1_next[line].sum_p2p1 = 9'(pix[P2]) + 9'(pix[P1]);
      line_s1_next[line].sum_q2q1 = 9'(pix[Q2]) + 9'(pix[Q1]);
      line_s1_next[line].sum_p3p2 = 9'(pix[P3]) + 9'(pix[P2]);
      line_s1_next[line].sum_q3q2 = 9'(pix[Q3]) + 9'(pix[Q2]);
      line_s1_next[line].sum_p1q1 = 9'(pix[P1]) + 9'(pix[Q1]);
      line_s1_next[line].sum_p1p0 = 9'(pix[P1]) + 9'(pix[P0]);
      line_s1_next[line].sum_q1q0 = 9'(pix[Q1]) + 9'(pix[Q0]);
    end
  end

  // decisions and filter terms
  // the rounding shifts drop the low bits of every sum
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    for (int line = 0; line < LINES; line++) begin
      line_s1_t s1;
      logic side_p;
      logic side_q;
      logic near;
      logic [9:0] sum_pq;
      logic signed [11:0] delta_sum;
      logic signed [11:0] p1_sum;
      logic signed [11:0] q1_sum;
      logic [10:0] p0_sum;
      logic [10:0] q0_sum;
      logic [10:0] p2_sum;
      logic [10:0] q2_sum;
      logic [9:0] p1_sum_strong;
      logic [9:0] q1_sum_strong;
      logic [9:0] p0_sum_weak;
      logic [9:0] q0_sum_weak;
      s1 = line_s1[line];
      side_p = (9'(s1.abs_p2p0) < 9'(beta_s1));
      side_q = (9'(s1.abs_q2q0) < 9'(beta_s1));
      near = (9'(s1.abs_p0q0) < (9'(alpha_s1[7:2]) + 9'd2));
      line_s2_next[line].pix = s1.pix;
      line_s2_next[line].filter = (s1.bs != 3'd0) && (s1.abs_p0q0 < alpha_s1) &&
          (9'(s1.abs_p1p0) < 9'(beta_s1)) && (9'(s1.abs_q1q0) < 9'(beta_s1));
      line_s2_next[line].strong_edge = (s1.bs >= BS_STRONG);
      line_s2_next[line].side_p = side_p;
      line_s2_next[line].side_q = side_q;
      line_s2_next[line].strong_p = !chroma_s1 && side_p && near;
      line_s2_next[line].strong_q = !chroma_s1 && side_q && near;
      line_s2_next[line].tc0 = s1.tc0;
      line_s2_next[line].tc = chroma_s1 ? s1.tc0 + 5'd1 : s1.tc0 + 5'(side_p) + 5'(side_q);

      // bS below 4
      delta_sum = 12'(s1.diff_q0p0 <<< 2) + 12'(s1.diff_p1q1) + 12'sd4;
      line_s2_next[line].delta_raw = 9'(delta_sum >>> 3);
      sum_pq = 10'(s1.sum_p0q0) + 10'd1;
      p1_sum = 12'(s1.diff_p2p1) + $signed({3'b0, sum_pq[9:1]});
      q1_sum = 12'(s1.diff_q2q1) + $signed({3'b0, sum_pq[9:1]});
      line_s2_next[line].delta_p1_raw = 10'(p1_sum >>> 1);
      line_s2_next[line].delta_q1_raw = 10'(q1_sum >>> 1);

      // bS equal to 4
      p0_sum = 11'(s1.sum_p2q1) + 11'({s1.pix[P1], 1'b0}) + 11'({s1.sum_p0q0, 1'b0}) + 11'd4;
      q0_sum = 11'(s1.sum_q2p1) + 11'({s1.pix[Q1], 1'b0}) + 11'({s1.sum_p0q0, 1'b0}) + 11'd4;
      p1_sum_strong = 10'(s1.sum_p2p1) + 10'(s1.sum_p0q0) + 10'd2;
      q1_sum_strong = 10'(s1.sum_q2q1) + 10'(s1.sum_p0q0) + 10'd2;
      p2_sum = 11'({s1.sum_p3p2, 1'b0}) + 11'(s1.sum_p2p1) + 11'(s1.sum_p0q0) + 11'd4;
      q2_sum = 11'({s1.sum_q3q2, 1'b0}) + 11'(s1.sum_q2q1) + 11'(s1.sum_p0q0) + 11'd4;
      p0_sum_weak = 10'(s1.sum_p1q1) + 10'(s1.sum_p1p0) + 10'd2;
      q0_sum_weak = 10'(s1.sum_p1q1) + 10'(s1.sum_q1q0) + 10'd2;
      line_s2_next[line].p0_strong = p0_sum[10:3];
      line_s2_next[line].q0_strong = q0_sum[10:3];
      line_s2_next[line].p1_strong = p1_sum_strong[9:2];
      line_s2_next[line].q1_strong = q1_sum_strong[9:2];
      line_s2_next[line].p2_strong = p2_sum[10:3];
      line_s2_next[line].q2_strong = q2_sum[10:3];
      line_s2_next[line].p0_weak = p0_sum_weak[9:2];
      line_s2_next[line].q0_weak = q0_sum_weak[9:2];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else if (clear) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      line_s1 <= line_s1_next;
      tag_s1 <= in_tag;
      chroma_s1 <= in_chroma;
      alpha_s1 <= in_alpha;
      beta_s1 <= in_beta;
    end
    if (valid_s1) begin
      line_s2 <= line_s2_next;
      tag_s2 <= tag_s1;
      chroma_s2 <= chroma_s1;
    end
  end

  // clipping and selection
  always_comb begin
    for (int line = 0; line < LINES; line++) begin
      line_s2_t s2;
      logic signed [9:0] delta;
      logic signed [9:0] delta_p1;
      logic signed [9:0] delta_q1;
      logic [7:0][PIX_W-1:0] pix;
      s2 = line_s2[line];
      pix = s2.pix;
      delta = clip_signed(10'(s2.delta_raw), s2.tc);
      delta_p1 = clip_signed(s2.delta_p1_raw, s2.tc0);
      delta_q1 = clip_signed(s2.delta_q1_raw, s2.tc0);
      if (s2.filter) begin
        if (s2.strong_edge) begin
          pix[P0] = s2.strong_p ? s2.p0_strong : s2.p0_weak;
          pix[Q0] = s2.strong_q ? s2.q0_strong : s2.q0_weak;
          if (s2.strong_p) begin
            pix[P1] = s2.p1_strong;
            pix[P2] = s2.p2_strong;
          end
          if (s2.strong_q) begin
            pix[Q1] = s2.q1_strong;
            pix[Q2] = s2.q2_strong;
          end
        end else begin
          pix[P0] = clip_pixel(11'($signed({3'b0, s2.pix[P0]})) + 11'(delta));
          pix[Q0] = clip_pixel(11'($signed({3'b0, s2.pix[Q0]})) - 11'(delta));
          if (!chroma_s2 && s2.side_p) begin
            pix[P1] = 8'(10'($signed({2'b0, s2.pix[P1]})) + delta_p1);
          end
          if (!chroma_s2 && s2.side_q) begin
            pix[Q1] = 8'(10'($signed({2'b0, s2.pix[Q1]})) + delta_q1);
          end
        end
      end
      out_pix[line] = pix;
    end
  end

  assign out_valid = valid_s2;
  assign out_tag   = tag_s2;

endmodule
