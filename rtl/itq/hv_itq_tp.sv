module hv_itq_tp
  import hv_itq_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic                         beat_valid_s7,
    input  beat_t                        beat_s7,
    input  logic  [LANES-1:0][ROW_W-1:0] row_s7,
    output logic                         beat_valid_c1,
    output beat_t                        beat_c1,
    output logic  [LANES-1:0][ROW_W-1:0] col_c1
);

  // a 4x4 column pass starts two beats after its rows, an 8x8 one eight beats after
  localparam int unsigned DELAY_4X4 = 2;
  localparam int unsigned DELAY_8X8 = 8;

  logic signed [ROW_W-1:0] buffer[8][8];

  logic store_s7;
  logic column_s7;
  logic [DELAY_8X8-1:0] delay_valid;
  beat_t delay_beat[DELAY_8X8];

  logic beat_valid_c0;
  beat_t beat_c0;
  logic short_c0;
  logic long_c0;
  logic signed [ROW_W-1:0] col_c0[LANES];

  assign store_s7  = beat_valid_s7 && (beat_s7.op inside {OP_T4, OP_T8, OP_PCM, OP_LUMA_HAD});
  assign column_s7 = store_s7 || (beat_valid_s7 && (beat_s7.op == OP_RECORD));

  // row write
  always_ff @(posedge clk) begin
    if (store_s7) begin
      if (beat_s7.op == OP_T8) begin
        for (int col = 0; col < 8; col++) begin
          buffer[beat_s7.row][col] <= row_s7[col];
        end
      end else begin
        for (int col = 0; col < 4; col++) begin
          buffer[{beat_s7.quad, beat_s7.row[0], 1'b0}][col] <= row_s7[col];
          buffer[{beat_s7.quad, beat_s7.row[0], 1'b1}][col] <= row_s7[col+4];
        end
      end
    end
  end

  // column schedule
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid <= '0;
    end else if (clear) begin
      delay_valid <= '0;
    end else begin
      delay_valid <= {delay_valid[DELAY_8X8-2:0], column_s7};
    end
  end

  always_ff @(posedge clk) begin
    if (column_s7) delay_beat[0] <= beat_s7;
    for (int stage = 1; stage < DELAY_8X8; stage++) begin
      if (delay_valid[stage-1]) delay_beat[stage] <= delay_beat[stage-1];
    end
  end

  assign short_c0 = delay_valid[DELAY_4X4-1] && (delay_beat[DELAY_4X4-1].op != OP_T8);
  assign long_c0 = delay_valid[DELAY_8X8-1] && (delay_beat[DELAY_8X8-1].op == OP_T8);
  assign beat_valid_c0 = short_c0 || long_c0;
  assign beat_c0 = long_c0 ? delay_beat[DELAY_8X8-1] : delay_beat[DELAY_4X4-1];

  // column read
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      col_c0[lane] = '0;
    end
    if (beat_c0.op == OP_T8) begin
      for (int row = 0; row < 8; row++) begin
        col_c0[row] = buffer[row][beat_c0.row];
      end
    end else begin
      for (int row = 0; row < 4; row++) begin
        col_c0[row]   = buffer[{beat_c0.quad, 2'(row)}][{1'b0, beat_c0.row[0], 1'b0}];
        col_c0[row+4] = buffer[{beat_c0.quad, 2'(row)}][{1'b0, beat_c0.row[0], 1'b1}];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_c1 <= 1'b0;
    end else if (clear) begin
      beat_valid_c1 <= 1'b0;
    end else begin
      beat_valid_c1 <= beat_valid_c0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_c0) begin
      beat_c1 <= beat_c0;
      for (int lane = 0; lane < LANES; lane++) begin
        col_c1[lane] <= col_c0[lane];
      end
    end
  end

endmodule
