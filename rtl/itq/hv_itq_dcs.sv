module hv_itq_dcs
  import hv_pkg::*;
  import hv_itq_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    // only op, row and last of each beat are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                          scale_valid_s5,
    input  beat_t                         beat_s5,
    input  logic  [ LANES-1:0][DEQ_W-1:0] data_s5,
    input  logic                          row_valid_s7,
    input  beat_t                         beat_s7,
    input  logic  [ LANES-1:0][ROW_W-1:0] row_s7,
    input  logic                          col_valid_c3,
    input  beat_t                         beat_c3,
    input  logic  [ LANES-1:0][COL_W-1:0] col_c3,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic  [NUM_DC-1:0][ DC_W-1:0] dc_value,
    output logic  [NUM_DC-1:0]            dc_nonzero,
    output logic  [       2:0]            dc_done
);

  localparam int unsigned CHROMA_BASE = 16;

  logic scale_luma;
  logic scale_chroma;
  logic had_chroma;
  logic had_luma;

  // 2x2 Hadamard outputs come out as f00, f10, f11, f01
  localparam int unsigned CHROMA_POS[4] = '{0, 2, 3, 1};

  function automatic logic signed [DC_W-1:0] clamp(input logic signed [COL_W-1:0] value);
    if (value > COL_W'(32767)) return 16'sd32767;
    if (value < -COL_W'(32768)) return -16'sd32768;
    return DC_W'(value);
  endfunction

  assign scale_luma = scale_valid_s5 && (beat_s5.op == OP_LUMA_SCALE);
  assign scale_chroma = scale_valid_s5 && (beat_s5.op == OP_CHROMA_SCALE);
  assign had_chroma = row_valid_s7 && (beat_s7.op == OP_CHROMA_HAD);
  assign had_luma = col_valid_c3 && (beat_c3.op == OP_LUMA_HAD);

  // the Hadamard results are written raw and scaled in place afterwards
  always_ff @(posedge clk) begin
    if (had_luma) begin
      for (int row = 0; row < 4; row++) begin
        dc_value[4*row+2*beat_c3.row[0]]   <= clamp(col_c3[row]);
        dc_value[4*row+2*beat_c3.row[0]+1] <= clamp(col_c3[row+4]);
      end
    end
    if (had_chroma) begin
      for (int k = 0; k < 4; k++) begin
        dc_value[CHROMA_BASE+CHROMA_POS[k]]   <= clamp(COL_W'($signed(row_s7[k])));
        dc_value[CHROMA_BASE+4+CHROMA_POS[k]] <= clamp(COL_W'($signed(row_s7[k+4])));
      end
    end
    if (scale_luma) begin
      for (int lane = 0; lane < LANES; lane++) begin
        dc_value[8*beat_s5.row[0]+lane] <= data_s5[lane];
      end
    end
    if (scale_chroma) begin
      for (int lane = 0; lane < 4; lane++) begin
        dc_value[CHROMA_BASE+4*beat_s5.row[0]+lane] <= data_s5[lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_nonzero <= '0;
    end else if (clear) begin
      dc_nonzero <= '0;
    end else begin
      if (scale_luma) begin
        for (int lane = 0; lane < LANES; lane++) begin
          dc_nonzero[8*beat_s5.row[0]+lane] <= (data_s5[lane] != '0);
        end
      end
      if (scale_chroma) begin
        for (int lane = 0; lane < 4; lane++) begin
          dc_nonzero[CHROMA_BASE+4*beat_s5.row[0]+lane] <= (data_s5[lane] != '0);
        end
      end
    end
  end

  assign dc_done[0] = (scale_luma || scale_chroma) && beat_s5.last;
  assign dc_done[1] = had_chroma && beat_s7.last;
  assign dc_done[2] = had_luma && beat_c3.last;

endmodule
