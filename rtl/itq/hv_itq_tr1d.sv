module hv_itq_tr1d
  import hv_itq_pkg::*;
#(
    parameter  int unsigned IN_W  = 16,
    localparam int unsigned OUT_W = IN_W + 3
) (
    input  logic                            clk,
    input  logic                            stage1_en,
    input  logic                            stage2_en,
    input  tr_mode_e                        mode_s0,
    input  logic     [LANES-1:0][ IN_W-1:0] data_s0,
    output logic     [LANES-1:0][OUT_W-1:0] data_s2
);

  typedef logic signed [OUT_W-1:0] word_t;

  word_t in_word[LANES];
  logic  halve_s0;

  word_t even_x[4];
  word_t even_out[4];
  word_t pair_out[4];
  word_t odd_a[4];

  tr_mode_e mode_s1;
  word_t    even_s1[4];
  word_t    pair_s1[4];
  word_t    odd_s1[4];

  word_t odd_b[4];

  // four-point butterfly, a Hadamard row when the half taps are off
  function automatic void butterfly4(input word_t x0, input word_t x1, input word_t x2,
                                     input word_t x3, input logic halve, output word_t y[4]);
    word_t e;
    word_t f;
    word_t g;
    word_t h;
    e = x0 + x2;
    f = x0 - x2;
    g = (halve ? (x1 >>> 1) : x1) - x3;
    h = x1 + (halve ? (x3 >>> 1) : x3);
    y[0] = e + h;
    y[1] = f + g;
    y[2] = f - g;
    y[3] = e - h;
  endfunction

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      in_word[lane] = word_t'($signed(data_s0[lane]));
    end
  end

  assign halve_s0 = (mode_s0 != TR_HAD4);

  // even half, shared by the 8-point even part and the first 4-point row
  always_comb begin
    if (mode_s0 == TR_IDCT8) begin
      even_x[0] = in_word[0];
      even_x[1] = in_word[2];
      even_x[2] = in_word[4];
      even_x[3] = in_word[6];
    end else begin
      even_x[0] = in_word[0];
      even_x[1] = in_word[1];
      even_x[2] = in_word[2];
      even_x[3] = in_word[3];
    end
    butterfly4(even_x[0], even_x[1], even_x[2], even_x[3], halve_s0, even_out);
    butterfly4(in_word[4], in_word[5], in_word[6], in_word[7], halve_s0, pair_out);
  end

  // odd part of the 8-point transform, common terms first
  always_comb begin
    word_t d1;
    word_t d3;
    word_t d5;
    word_t d7;
    d1 = in_word[1];
    d3 = in_word[3];
    d5 = in_word[5];
    d7 = in_word[7];
    odd_a[0] = (d5 - d3) - (d7 + (d7 >>> 1));
    odd_a[1] = (d1 + d7) - (d3 + (d3 >>> 1));
    odd_a[2] = (d7 - d1) + (d5 + (d5 >>> 1));
    odd_a[3] = (d3 + d5) + (d1 + (d1 >>> 1));
  end

  // stage 1
  always_ff @(posedge clk) begin
    if (stage1_en) begin
      mode_s1 <= mode_s0;
      for (int k = 0; k < 4; k++) begin
        even_s1[k] <= (mode_s0 == TR_BYPASS) ? in_word[k] : even_out[k];
        pair_s1[k] <= (mode_s0 == TR_BYPASS) ? in_word[k+4] : pair_out[k];
        odd_s1[k]  <= odd_a[k];
      end
    end
  end

  always_comb begin
    odd_b[0] = odd_s1[0] + (odd_s1[3] >>> 2);
    odd_b[1] = odd_s1[1] + (odd_s1[2] >>> 2);
    odd_b[2] = (odd_s1[1] >>> 2) - odd_s1[2];
    odd_b[3] = odd_s1[3] - (odd_s1[0] >>> 2);
  end

  // stage 2
  always_ff @(posedge clk) begin
    if (stage2_en) begin
      if (mode_s1 == TR_IDCT8) begin
        data_s2[0] <= even_s1[0] + odd_b[3];
        data_s2[1] <= even_s1[1] + odd_b[2];
        data_s2[2] <= even_s1[2] + odd_b[1];
        data_s2[3] <= even_s1[3] + odd_b[0];
        data_s2[4] <= even_s1[3] - odd_b[0];
        data_s2[5] <= even_s1[2] - odd_b[1];
        data_s2[6] <= even_s1[1] - odd_b[2];
        data_s2[7] <= even_s1[0] - odd_b[3];
      end else begin
        for (int k = 0; k < 4; k++) begin
          data_s2[k]   <= even_s1[k];
          data_s2[k+4] <= pair_s1[k];
        end
      end
    end
  end

endmodule
