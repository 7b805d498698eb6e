module hv_itq_deq
  import hv_pkg::*;
  import hv_itq_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               clear,
    input  logic                               beat_valid_s0,
    input  beat_t                              beat_s0,
    input  logic  [BLK_BITS-1:0]               bank_even_s1,
    input  logic  [BLK_BITS-1:0]               bank_odd_s1,
    input  logic  [   LANES-1:0][WEIGHT_W-1:0] weight_s1,
    input  logic  [  NUM_DC-1:0][    DC_W-1:0] dc_value,
    output logic                               beat_valid_s5,
    output beat_t                              beat_s5,
    output logic  [   LANES-1:0][   DEQ_W-1:0] data_s5
);

  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [PROD_W+4:0] wide_t;

  localparam logic signed [DEQ_W-1:0] DEQ_MAX = {1'b0, {(DEQ_W - 1) {1'b1}}};
  localparam logic signed [DEQ_W-1:0] DEQ_MIN = {1'b1, {(DEQ_W - 1) {1'b0}}};

  logic                                                beat_valid_s1;
  logic                                                beat_valid_s2;
  logic                                                beat_valid_s3;
  logic                                                beat_valid_s4;
  beat_t                                               beat_s1;
  beat_t                                               beat_s2;
  beat_t                                               beat_s3;
  beat_t                                               beat_s4;

  logic        [         3:0][LANES/2-1:0][COEF_W-1:0] even_rows_s1;
  logic        [         3:0][LANES/2-1:0][COEF_W-1:0] odd_rows_s1;
  logic        [         3:0][LANES/2-1:0][COEF_W-1:0] block_rows_s1;
  logic                                                block_sent_s1;
  logic        [         1:0]                          half_s1;
  level_t                                              level_s1      [LANES];
  logic        [WEIGHT_W-1:0]                          lane_weight_s1[LANES];
  logic        [  NORM_W-1:0]                          lane_norm_s1  [LANES];

  level_t                                              level_s2      [LANES];
  logic        [WEIGHT_W-1:0]                          weight_s2     [LANES];
  logic        [  NORM_W-1:0]                          norm_s2       [LANES];
  level_t                                              level_s3      [LANES];
  logic        [ SCALE_W-1:0]                          scale_s3      [LANES];
  logic signed [  PROD_W-1:0]                          product_s4    [LANES];

  logic signed [   DEQ_W-1:0]                          scaled_s4     [LANES];

  // beat pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
      beat_valid_s2 <= 1'b0;
      beat_valid_s3 <= 1'b0;
      beat_valid_s4 <= 1'b0;
      beat_valid_s5 <= 1'b0;
    end else if (clear) begin
      beat_valid_s1 <= 1'b0;
      beat_valid_s2 <= 1'b0;
      beat_valid_s3 <= 1'b0;
      beat_valid_s4 <= 1'b0;
      beat_valid_s5 <= 1'b0;
    end else begin
      beat_valid_s1 <= beat_valid_s0;
      beat_valid_s2 <= beat_valid_s1;
      beat_valid_s3 <= beat_valid_s2;
      beat_valid_s4 <= beat_valid_s3;
      beat_valid_s5 <= beat_valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_s0) beat_s1 <= beat_s0;
    if (beat_valid_s1) beat_s2 <= beat_s1;
    if (beat_valid_s2) beat_s3 <= beat_s2;
    if (beat_valid_s3) beat_s4 <= beat_s3;
    if (beat_valid_s4) beat_s5 <= beat_s4;
  end

  // level select
  assign even_rows_s1 = bank_even_s1;
  assign odd_rows_s1 = bank_odd_s1;
  assign block_rows_s1 = beat_s1.odd ? odd_rows_s1 : even_rows_s1;
  assign block_sent_s1 = beat_s1.odd ? beat_s1.sent[1] : beat_s1.sent[0];
  assign half_s1 = {beat_s1.row[0], 1'b0};

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      level_s1[lane] = '0;
    end
    case (beat_s1.op)
      OP_T4, OP_PCM, OP_LUMA_HAD: begin
        for (int col = 0; col < 4; col++) begin
          level_s1[col]   = block_sent_s1 ? level_t'(block_rows_s1[half_s1][col]) : '0;
          level_s1[col+4] = block_sent_s1 ? level_t'(block_rows_s1[half_s1+2'd1][col]) : '0;
        end
      end
      OP_T8: begin
        for (int col = 0; col < 4; col++) begin
          level_s1[col]   = beat_s1.sent[0] ? level_t'(even_rows_s1[beat_s1.row[1:0]][col]) : '0;
          level_s1[col+4] = beat_s1.sent[1] ? level_t'(odd_rows_s1[beat_s1.row[1:0]][col]) : '0;
        end
      end
      OP_CHROMA_HAD: begin
        for (int col = 0; col < 4; col++) begin
          level_s1[col]   = beat_s1.sent[1] ? level_t'(odd_rows_s1[0][col]) : '0;
          level_s1[col+4] = beat_s1.sent[0] ? level_t'(even_rows_s1[0][col]) : '0;
        end
      end
      OP_LUMA_SCALE: begin
        for (int lane = 0; lane < LANES; lane++) begin
          level_s1[lane] = beat_s1.row[0] ? dc_value[lane+8] : dc_value[lane];
        end
      end
      OP_CHROMA_SCALE: begin
        for (int lane = 0; lane < 4; lane++) begin
          level_s1[lane] = beat_s1.row[0] ? dc_value[lane+20] : dc_value[lane+16];
        end
      end
      default: ;
    endcase
  end

  // weight and normAdjust per lane
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      case (beat_s1.op)
        OP_T4: begin
          lane_weight_s1[lane] = weight_s1[lane];
          lane_norm_s1[lane] = norm_adjust4(beat_s1.qp_mod, {lane[0] ^ lane[2], lane[0] & lane[2]});
        end
        OP_T8: begin
          lane_weight_s1[lane] = weight_s1[lane];
          lane_norm_s1[lane] =
              norm_adjust8(beat_s1.qp_mod, norm_class8(beat_s1.row[1:0], lane[1:0]));
        end
        OP_LUMA_SCALE, OP_CHROMA_SCALE: begin
          lane_weight_s1[lane] = weight_s1[0];
          lane_norm_s1[lane]   = norm_adjust4(beat_s1.qp_mod, 2'd0);
        end
        default: begin
          lane_weight_s1[lane] = WEIGHT_W'(1);
          lane_norm_s1[lane]   = NORM_W'(1);
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_s1) begin
      for (int lane = 0; lane < LANES; lane++) begin
        level_s2[lane]  <= level_s1[lane];
        weight_s2[lane] <= lane_weight_s1[lane];
        norm_s2[lane]   <= lane_norm_s1[lane];
      end
    end
  end

  // LevelScale
  always_ff @(posedge clk) begin
    if (beat_valid_s2) begin
      for (int lane = 0; lane < LANES; lane++) begin
        level_s3[lane] <= level_s2[lane];
        scale_s3[lane] <= weight_s2[lane] * norm_s2[lane];
      end
    end
  end

  // level times LevelScale
  always_ff @(posedge clk) begin
    if (beat_valid_s3) begin
      for (int lane = 0; lane < LANES; lane++) begin
        product_s4[lane] <= level_s3[lane] * $signed({1'b0, scale_s3[lane]});
      end
    end
  end

  // shift with rounding, then the 16-bit range of a conforming stream
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      wide_t product;
      wide_t shifted;
      logic [2:0] right;
      product = wide_t'(product_s4[lane]);
      right   = 3'(-beat_s4.shift);
      if (beat_s4.shift >= 0) begin
        shifted = product <<< beat_s4.shift;
      end else if (beat_s4.round) begin
        shifted = (product + (wide_t'(1) <<< (right - 3'd1))) >>> right;
      end else begin
        shifted = product >>> right;
      end
      if (shifted > wide_t'(DEQ_MAX)) begin
        scaled_s4[lane] = DEQ_MAX;
      end else if (shifted < wide_t'(DEQ_MIN)) begin
        scaled_s4[lane] = DEQ_MIN;
      end else begin
        scaled_s4[lane] = DEQ_W'(shifted);
      end
    end
  end

  // the DC of an AC block comes from the DC path
  always_ff @(posedge clk) begin
    if (beat_valid_s4) begin
      for (int lane = 0; lane < LANES; lane++) begin
        data_s5[lane] <= scaled_s4[lane];
      end
      if (beat_s4.dc_insert) begin
        data_s5[0] <= dc_value[beat_s4.dc_index];
      end
    end
  end

endmodule
