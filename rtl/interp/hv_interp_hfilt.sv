module hv_interp_hfilt
  import hv_pkg::*;
  import hv_interp_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       clear,
    input  logic                                       seq_filt_valid_s0,
    input  logic     [REF_ROW_SAMPLES-1:0][ PIX_W-1:0] seq_filt_pix_s0,
    input  logic     [REF_ROW_SAMPLES-1:0][ PIX_W-1:0] seq_filt_below_s0,
    input  row_tag_t                                   seq_filt_tag_s0,
    output logic                                       hfilt_valid_s2,
    output row_tag_t                                   hfilt_tag_s2,
    output logic     [      FULL_COLS-1:0][ PIX_W-1:0] hfilt_full_s2,
    output logic     [          LANES-1:0][HALF_W-1:0] hfilt_half_s2,
    output logic                                       hfilt_busy
);

  // samples under each lane, the upper lanes take the second row of a paired transfer
  logic [LANES-1:0][TAPS-1:0][PIX_W-1:0] taps_s0;
  logic [FULL_COLS-1:0][PIX_W-1:0] cols_s0;

  always_comb begin
    for (int x = 0; x < LANES; x++) begin
      for (int t = 0; t < TAPS; t++) begin
        if (seq_filt_tag_s0.paired && x >= HALF_LANES) begin
          taps_s0[x][t] = seq_filt_below_s0[x-HALF_LANES+t];
        end else begin
          taps_s0[x][t] = seq_filt_pix_s0[x+t];
        end
      end
    end
    for (int col = 0; col < FULL_COLS; col++) begin
      if (col < HALF_COLS) begin
        cols_s0[col] = seq_filt_pix_s0[col+2];
      end else if (seq_filt_tag_s0.paired) begin
        cols_s0[col] = seq_filt_below_s0[col-HALF_COLS+2];
      end else begin
        cols_s0[col] = seq_filt_pix_s0[col+1];
      end
    end
  end

  // pair sums, or the two horizontal bilinear products of a chroma row
  logic                                 valid_s1;
  row_tag_t                             tag_s1;
  logic     [FULL_COLS-1:0][ PIX_W-1:0] full_s1;
  logic     [    LANES-1:0][HSUM_W-1:0] outer_s1;
  logic     [    LANES-1:0][HSUM_W-1:0] mid_s1;
  logic     [    LANES-1:0][   PIX_W:0] inner_s1;
  logic     [          3:0]             near_x;
  logic                                 valid_s2;

  assign near_x = 4'd8 - 4'(seq_filt_tag_s0.phase_x);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else if (clear) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= seq_filt_valid_s0;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_filt_valid_s0) begin
      tag_s1  <= seq_filt_tag_s0;
      full_s1 <= cols_s0;
      for (int x = 0; x < LANES; x++) begin
        if (seq_filt_tag_s0.chroma) begin
          outer_s1[x] <= HSUM_W'(near_x) * HSUM_W'(taps_s0[x][0]);
          mid_s1[x]   <= HSUM_W'(seq_filt_tag_s0.phase_x) * HSUM_W'(taps_s0[x][2]);
        end else begin
          outer_s1[x] <= HSUM_W'(taps_s0[x][0]) + HSUM_W'(taps_s0[x][5]);
          mid_s1[x]   <= HSUM_W'(taps_s0[x][1]) + HSUM_W'(taps_s0[x][4]);
        end
        inner_s1[x] <= (PIX_W + 1)'(taps_s0[x][2]) + (PIX_W + 1)'(taps_s0[x][3]);
      end
    end
  end

  // six-tap sum as outer + 5 * (4 * inner - mid)
  logic [LANES-1:0][HALF_W-1:0] diff_s1;

  assign hfilt_valid_s2 = valid_s2;
  assign hfilt_busy = valid_s1 || valid_s2;

  always_comb begin
    for (int x = 0; x < LANES; x++) begin
      diff_s1[x] = (HALF_W'(inner_s1[x]) << 2) - HALF_W'(mid_s1[x]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      hfilt_tag_s2  <= tag_s1;
      hfilt_full_s2 <= full_s1;
      for (int x = 0; x < LANES; x++) begin
        if (tag_s1.chroma) begin
          hfilt_half_s2[x] <= HALF_W'(outer_s1[x]) + HALF_W'(mid_s1[x]);
        end else begin
          hfilt_half_s2[x] <= HALF_W'(outer_s1[x]) + (diff_s1[x] << 2) + diff_s1[x];
        end
      end
    end
  end

endmodule
