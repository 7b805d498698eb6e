module hv_mcf_setup
  import hv_pkg::*;
  import hv_mcf_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  flush,
    input  logic       [MB_DIM_W-1:0]             cfg_width_mbs,
    input  logic       [MB_DIM_W-1:0]             cfg_height_mbs,
    input  logic                                  cfg_interlaced,
    input  logic       [  ADDR_W-1:0]             cfg_chroma_offset,
    input  logic       [ NUM_DPB-1:0][ADDR_W-1:0] cfg_dpb_base,
    input  logic       [ NUM_DPB-1:0]             cfg_dpb_valid,
    input  logic                                  in_valid,
    output logic                                  in_ready,
    // the command's own end-of-macroblock flag is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  fetch_cmd_t                            in_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                  out_valid,
    input  logic                                  out_ready,
    output walk_cmd_t                             out_cmd,
    output logic                                  dpb_error,
    output logic                                  busy
);

  typedef struct packed {
    logic [DPB_IDX_W-1:0]          dpb;
    logic                          chroma;
    map_e                          map;
    logic                          bottom;
    logic signed [REF_COORD_W-1:0] x;
    logic signed [REF_COORD_W-1:0] y;
    logic [4:0]                    width;
    logic [4:0]                    height;
    logic [PIX_DIM_W-1:0]          x_lo;
    logic [PIX_DIM_W-1:0]          x_hi;
    logic [PIX_DIM_W-1:0]          y_lo;
    logic [PIX_DIM_W-1:0]          y_hi;
    logic [PIX_DIM_W-1:0]          x_max;
    logic [PIX_DIM_W-1:0]          y_max;
  } clamp_t;

  localparam int unsigned COORD_EXT_W = REF_COORD_W + 1;
  localparam int unsigned MB_INDEX_W = MB_ADDR_W + 1;
  localparam logic signed [COORD_EXT_W-1:0] X_POS_MIN = -32;
  localparam logic signed [COORD_EXT_W-1:0] X_POS_MAX = 63;

  logic                       advance;
  logic                       s1_valid;
  logic                       s2_valid;
  clamp_t                     s1;
  walk_cmd_t                  s2;
  logic      [MB_INDEX_W-1:0] s2_mb_index;
  logic      [    ADDR_W-1:0] s2_plane_base;

  assign advance = !out_valid || out_ready;
  assign in_ready = advance;
  assign busy = s1_valid || s2_valid || out_valid;

  // clamp limits of the access
  logic                          in_chroma;
  logic                          in_field;
  map_e                          in_map;
  logic        [  PIX_DIM_W-1:0] in_x_max;
  logic        [  PIX_DIM_W-1:0] in_y_max;
  logic signed [COORD_EXT_W-1:0] in_x_end;
  logic signed [COORD_EXT_W-1:0] in_y_end;

  assign in_chroma = (in_cmd.plane == FETCH_CHROMA);
  assign in_field  = in_cmd.field;

  // A field command reads field rows in every stream, because MPEG-2 frame pictures of a stream
  // without S_CFG.INTERLACED predict from the fields of frame-ordered buffers.
  always_comb begin
    if (in_field) in_map = cfg_interlaced ? MAP_FIELD : MAP_WEAVE;
    else in_map = cfg_interlaced ? MAP_SPLIT : MAP_FRAME;
  end

  always_comb begin
    in_x_max = PIX_DIM_W'({cfg_width_mbs, 4'b0} - 1'b1);
    in_y_max = PIX_DIM_W'({cfg_height_mbs, 4'b0} - 1'b1);
    if (in_chroma) begin
      in_x_max = PIX_DIM_W'({cfg_width_mbs, 3'b0} - 1'b1);
      in_y_max = in_field ? PIX_DIM_W'({cfg_height_mbs, 2'b0} - 1'b1) :
          PIX_DIM_W'({cfg_height_mbs, 3'b0} - 1'b1);
    end else if (in_field) begin
      in_y_max = PIX_DIM_W'({cfg_height_mbs, 3'b0} - 1'b1);
    end
  end

  assign in_x_end = COORD_EXT_W'(in_cmd.x) + COORD_EXT_W'(in_cmd.width) - 1'b1;
  assign in_y_end = COORD_EXT_W'(in_cmd.y) + COORD_EXT_W'(in_cmd.height) - 1'b1;

  function automatic logic [PIX_DIM_W-1:0] clamp(input logic signed [COORD_EXT_W-1:0] value,
                                                 input logic [PIX_DIM_W-1:0] limit);
    if (value < 0) return '0;
    if (value > $signed(COORD_EXT_W'(limit))) return limit;
    return PIX_DIM_W'(value);
  endfunction

  // clamp to the picture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (flush) begin
      s1_valid <= 1'b0;
    end else if (advance) begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && in_valid) begin
      s1.dpb <= in_cmd.dpb;
      s1.chroma <= in_chroma;
      s1.map <= in_map;
      s1.bottom <= in_field && in_cmd.bottom_field;
      s1.x <= in_cmd.x;
      s1.y <= in_cmd.y;
      s1.width <= in_cmd.width;
      s1.height <= in_cmd.height;
      s1.x_lo <= clamp(COORD_EXT_W'(in_cmd.x), in_x_max);
      s1.x_hi <= clamp(in_x_end, in_x_max);
      s1.y_lo <= clamp(COORD_EXT_W'(in_cmd.y), in_y_max);
      s1.y_hi <= clamp(in_y_end, in_y_max);
      s1.x_max <= in_x_max;
      s1.y_max <= in_y_max;
    end
  end

  // line columns, macroblock rows and macroblock index
  logic [MB_X_W-1:0] s1_c0;
  logic [MB_X_W-1:0] s1_c1;
  logic [PIX_DIM_W-1:0] s1_base_x;
  logic signed [COORD_EXT_W-1:0] s1_x_pos;
  logic [PIX_DIM_W-1:0] s1_x_max;
  logic [MB_Y_W-1:0] s1_m0;
  logic [MB_Y_W-1:0] s1_m1;
  logic [1:0] s1_k_first;
  logic [1:0] s1_k_last;
  logic [1:0] s1_k_min;
  logic [1:0] s1_k_max;
  logic [DPB_IDX_W-1:0] s1_dpb;
  logic s1_assigned;

  assign s1_c0 = s1.chroma ? MB_X_W'(s1.x_lo >> 3) : MB_X_W'(s1.x_lo >> 4);
  assign s1_c1 = s1.chroma ? MB_X_W'(s1.x_hi >> 3) : MB_X_W'(s1.x_hi >> 4);
  assign s1_base_x = s1.chroma ? PIX_DIM_W'({s1_c0, 3'b0}) : PIX_DIM_W'({s1_c0, 4'b0});
  assign s1_x_pos = COORD_EXT_W'(s1.x) - $signed(COORD_EXT_W'(s1_base_x));
  assign s1_x_max = s1.x_max - s1_base_x;
  assign s1_dpb = (s1.dpb < DPB_IDX_W'(NUM_DPB)) ? s1.dpb : '0;
  assign s1_assigned = (s1.dpb < DPB_IDX_W'(NUM_DPB)) && cfg_dpb_valid[s1_dpb];

  // macroblock rows and lines in walk order
  always_comb begin
    s1_k_min = 2'd0;
    s1_k_max = s1.chroma ? 2'd1 : 2'd3;
    if (s1.chroma) begin
      case (s1.map)
        MAP_FIELD: begin
          s1_m0 = MB_Y_W'(s1.y_lo >> 2);
          s1_m1 = MB_Y_W'(s1.y_hi >> 2);
          s1_k_first = {1'b0, s1.bottom};
          s1_k_last = {1'b0, s1.bottom};
          s1_k_min = {1'b0, s1.bottom};
          s1_k_max = {1'b0, s1.bottom};
        end
        MAP_SPLIT: begin
          s1_m0 = MB_Y_W'(s1.y_lo >> 3);
          s1_m1 = MB_Y_W'(s1.y_hi >> 3);
          s1_k_first = 2'd0;
          s1_k_last = 2'd1;
        end
        MAP_WEAVE: begin
          s1_m0 = MB_Y_W'(s1.y_lo >> 2);
          s1_m1 = MB_Y_W'(s1.y_hi >> 2);
          s1_k_first = {1'b0, s1.y_lo[1]};
          s1_k_last = {1'b0, s1.y_hi[1]};
        end
        default: begin
          s1_m0 = MB_Y_W'(s1.y_lo >> 3);
          s1_m1 = MB_Y_W'(s1.y_hi >> 3);
          s1_k_first = {1'b0, s1.y_lo[2]};
          s1_k_last = {1'b0, s1.y_hi[2]};
        end
      endcase
    end else begin
      case (s1.map)
        MAP_FIELD: begin
          s1_m0 = MB_Y_W'(s1.y_lo >> 3);
          s1_m1 = MB_Y_W'(s1.y_hi >> 3);
          s1_k_first = {s1.bottom, s1.y_lo[2]};
          s1_k_last = {s1.bottom, s1.y_hi[2]};
          s1_k_min = {s1.bottom, 1'b0};
          s1_k_max = {s1.bottom, 1'b1};
        end
        MAP_SPLIT: begin
          s1_m0 = MB_Y_W'(s1.y_lo >> 4);
          s1_m1 = MB_Y_W'(s1.y_hi >> 4);
          s1_k_first = 2'd0;
          s1_k_last = 2'd3;
        end
        MAP_WEAVE: begin
          s1_m0 = MB_Y_W'(s1.y_lo >> 3);
          s1_m1 = MB_Y_W'(s1.y_hi >> 3);
          s1_k_first = s1.y_lo[2:1];
          s1_k_last = s1.y_hi[2:1];
        end
        default: begin
          s1_m0 = MB_Y_W'(s1.y_lo >> 4);
          s1_m1 = MB_Y_W'(s1.y_hi >> 4);
          s1_k_first = s1.y_lo[3:2];
          s1_k_last = s1.y_hi[3:2];
        end
      endcase
    end
  end

  // a command of an unassigned buffer reads no memory and is reported once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid  <= 1'b0;
      dpb_error <= 1'b0;
    end else if (flush) begin
      s2_valid  <= 1'b0;
      dpb_error <= 1'b0;
    end else begin
      dpb_error <= advance && s1_valid && !s1_assigned;
      if (advance) s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && s1_valid) begin
      s2.dpb <= s1.dpb;
      s2.m1 <= s1_m1;
      s2.k_first <= s1_k_first;
      s2.k_last <= s1_k_last;
      s2.k_min <= s1_k_min;
      s2.k_max <= s1_k_max;
      s2.c0 <= s1_c0;
      s2.y_lo <= s1.y_lo;
      s2.y_hi <= s1.y_hi;
      s2.mb_addr <= '0;
      s2.row.gray <= !s1_assigned;
      s2.row.chroma <= s1.chroma;
      s2.row.map <= s1.map;
      s2.row.bottom <= s1.bottom;
      s2.row.hash <= {s1.dpb[2:0], s1.chroma};
      s2.row.m0 <= s1_m0;
      s2.row.c0_bank <= s1_c0[BANK_W-1:0];
      s2.row.ncol_m1 <= 2'(s1_c1 - s1_c0);
      s2.row.y <= s1.y;
      s2.row.height <= s1.height;
      s2.row.y_max <= s1.y_max;
      s2.row.x_pos <= (s1_x_pos < X_POS_MIN) ? 8'(X_POS_MIN) :
          (s1_x_pos > X_POS_MAX) ? 8'(X_POS_MAX) : 8'(s1_x_pos);
      s2.row.x_max <= (s1_x_max > PIX_DIM_W'(63)) ? 6'd63 : 6'(s1_x_max);
      s2.row.width <= s1.width;
      s2_mb_index <= MB_INDEX_W'(s1_m0) * MB_INDEX_W'(cfg_width_mbs) + MB_INDEX_W'(s1_c0);
      s2_plane_base <= cfg_dpb_base[s1_dpb] + (s1.chroma ? cfg_chroma_offset : '0);
    end
  end

  // first macroblock address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (flush) begin
      out_valid <= 1'b0;
    end else if (advance) begin
      out_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && s2_valid) begin
      out_cmd <= s2;
      out_cmd.mb_addr <= s2_plane_base + (s2.row.chroma ? ADDR_W'({s2_mb_index, 7'b0}) :
          ADDR_W'({s2_mb_index, 8'b0}));
    end
  end

endmodule
