module hv_ipred_plane
  import hv_pkg::*;
  import hv_ipred_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 clear,
    input  logic                                 seq_plane_valid,
    input  comp_e                                seq_plane_comp,
    input  logic        [       16:0][PIX_W-1:0] ctx_plane_top,
    input  logic        [       16:0][PIX_W-1:0] ctx_plane_left,
    output logic                                 plane_pred_valid,
    output comp_e                                plane_pred_comp,
    output logic signed [PLANE_W-1:0]            plane_pred_base,
    output logic signed [PLANE_W-1:0]            plane_pred_b,
    output logic signed [PLANE_W-1:0]            plane_pred_c,
    output logic                                 plane_seq_busy
);

  localparam int unsigned STAGES = 7;
  localparam int unsigned DIFF_W = PIX_W + 1;
  localparam int unsigned TERM_W = PIX_W + 5;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [PLANE_W-1:0] wide_t;

  logic [STAGES-1:0] valid_q;
  comp_e comp_q[STAGES];

  diff_t h_diff_s1[8];
  diff_t v_diff_s1[8];
  logic [PIX_W:0] corner_sum_s1;

  term_t h_term_s2[8];
  term_t v_term_s2[8];
  logic [PIX_W:0] corner_sum_s2;

  wide_t h_half_s3[2];
  wide_t v_half_s3[2];
  logic [PIX_W:0] corner_sum_s3;

  wide_t h_sum_s4;
  wide_t v_sum_s4;
  logic [PIX_W:0] corner_sum_s4;

  wide_t b_num_s5;
  wide_t c_num_s5;
  logic [PIX_W:0] corner_sum_s5;

  wide_t b_s6;
  wide_t c_s6;
  wide_t b_offset_s6;
  wide_t c_offset_s6;
  wide_t a_s6;

  logic chroma_in;

  assign chroma_in = (seq_plane_comp != COMP_Y);

  // stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], seq_plane_valid};
    end
  end

  always_ff @(posedge clk) begin
    comp_q[0] <= seq_plane_comp;
    for (int s = 1; s < STAGES; s++) begin
      comp_q[s] <= comp_q[s-1];
    end
  end

  // differences across the centre, index 0 of each view is the corner
  function automatic diff_t diff(input logic [PIX_W-1:0] a, input logic [PIX_W-1:0] b);
    return diff_t'({1'b0, a}) - diff_t'({1'b0, b});
  endfunction

  always_ff @(posedge clk) begin
    if (seq_plane_valid) begin
      for (int k = 0; k < 8; k++) begin
        if (!chroma_in) begin
          h_diff_s1[k] <= diff(ctx_plane_top[9+k], ctx_plane_top[7-k]);
          v_diff_s1[k] <= diff(ctx_plane_left[9+k], ctx_plane_left[7-k]);
        end else if (k < 4) begin
          h_diff_s1[k] <= diff(ctx_plane_top[5+k], ctx_plane_top[3-k]);
          v_diff_s1[k] <= diff(ctx_plane_left[5+k], ctx_plane_left[3-k]);
        end else begin
          h_diff_s1[k] <= '0;
          v_diff_s1[k] <= '0;
        end
      end
      if (!chroma_in) begin
        corner_sum_s1 <= {1'b0, ctx_plane_top[16]} + {1'b0, ctx_plane_left[16]};
      end else begin
        corner_sum_s1 <= {1'b0, ctx_plane_top[8]} + {1'b0, ctx_plane_left[8]};
      end
    end
  end

  // weights 1 to 8 by shift and add
  function automatic term_t weight(input diff_t d, input int k);
    term_t x;
    x = TERM_W'(d);
    unique case (k)
      0: return x;
      1: return x <<< 1;
      2: return (x <<< 1) + x;
      3: return x <<< 2;
      4: return (x <<< 2) + x;
      5: return (x <<< 2) + (x <<< 1);
      6: return (x <<< 3) - x;
      default: return x <<< 3;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int k = 0; k < 8; k++) begin
        h_term_s2[k] <= weight(h_diff_s1[k], k);
        v_term_s2[k] <= weight(v_diff_s1[k], k);
      end
      corner_sum_s2 <= corner_sum_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int h = 0; h < 2; h++) begin
        h_half_s3[h] <= PLANE_W'(h_term_s2[4*h]) + PLANE_W'(h_term_s2[4*h+1])
            + PLANE_W'(h_term_s2[4*h+2]) + PLANE_W'(h_term_s2[4*h+3]);
        v_half_s3[h] <= PLANE_W'(v_term_s2[4*h]) + PLANE_W'(v_term_s2[4*h+1])
            + PLANE_W'(v_term_s2[4*h+2]) + PLANE_W'(v_term_s2[4*h+3]);
      end
      corner_sum_s3 <= corner_sum_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      h_sum_s4 <= h_half_s3[0] + h_half_s3[1];
      v_sum_s4 <= v_half_s3[0] + v_half_s3[1];
      corner_sum_s4 <= corner_sum_s3;
    end
  end

  // 5*H for luma, 34*H for chroma, with the rounding term
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      if (comp_q[3] == COMP_Y) begin
        b_num_s5 <= (h_sum_s4 <<< 2) + h_sum_s4 + PLANE_W'(32);
        c_num_s5 <= (v_sum_s4 <<< 2) + v_sum_s4 + PLANE_W'(32);
      end else begin
        b_num_s5 <= (h_sum_s4 <<< 5) + (h_sum_s4 <<< 1) + PLANE_W'(32);
        c_num_s5 <= (v_sum_s4 <<< 5) + (v_sum_s4 <<< 1) + PLANE_W'(32);
      end
      corner_sum_s5 <= corner_sum_s4;
    end
  end

  // centre offsets, 7 for luma and 3 for chroma
  wide_t b_next;
  wide_t c_next;

  assign b_next = b_num_s5 >>> 6;
  assign c_next = c_num_s5 >>> 6;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      b_s6 <= b_next;
      c_s6 <= c_next;
      if (comp_q[4] == COMP_Y) begin
        b_offset_s6 <= (b_next <<< 3) - b_next;
        c_offset_s6 <= (c_next <<< 3) - c_next;
      end else begin
        b_offset_s6 <= (b_next <<< 1) + b_next;
        c_offset_s6 <= (c_next <<< 1) + c_next;
      end
      a_s6 <= PLANE_W'({corner_sum_s5, 4'b0000}) + PLANE_W'(16);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      plane_pred_base <= a_s6 - b_offset_s6 - c_offset_s6;
      plane_pred_b <= b_s6;
      plane_pred_c <= c_s6;
    end
  end

  assign plane_pred_valid = valid_q[STAGES-1];
  assign plane_pred_comp  = comp_q[STAGES-1];
  assign plane_seq_busy   = |valid_q;

endmodule
