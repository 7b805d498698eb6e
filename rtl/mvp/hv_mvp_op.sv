module hv_mvp_op
  import hv_pkg::*;
  import hv_mvp_pkg::*;
(
    // only the kind, partition and sub-macroblock types are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  mb_syn_t       mb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          direct_spatial,
    input  logic          cfg_direct_8x8_inference,
    input  logic          seq_setup,
    input  logic    [1:0] seq_part,
    input  logic    [1:0] seq_sub,
    output op_e           op_kind,
    output logic    [1:0] op_x,
    output logic    [1:0] op_y,
    output logic    [2:0] op_w,
    output logic    [2:0] op_h,
    output logic    [1:0] op_shape,
    output logic    [1:0] op_pred,
    output logic          op_last,
    output logic    [1:0] next_sub_limit
);

  localparam logic [3:0] SUB_COUNT[4] = '{4'd1, 4'd2, 4'd2, 4'd4};

  logic       is_direct_mb;
  logic [3:0] quad_direct;
  logic [1:0] part_count;
  logic [3:0] sub_shape_code;

  assign is_direct_mb = (mb.info.kind == MB_B_SKIP);

  for (genvar q = 0; q < 4; q++) begin : g_quad_direct
    assign quad_direct[q] = is_direct_mb ||
        ((mb.info.kind == MB_B) && (mb.inter.partition == 2'd3) && (mb.inter.sub_type[q] == 4'd0));
  end

  assign part_count = (mb.inter.partition == 2'd0) ? 2'd0 : (mb.inter.partition == 2'd3) ? 2'd3 : 2'd1;

  // sub-macroblock shape 0 8x8, 1 8x4, 2 4x8, 3 4x4 and its lists
  logic [1:0] sub_shape;
  logic [1:0] sub_pred;

  always_comb begin
    sub_shape = 2'd0;
    sub_pred = 2'b01;
    sub_shape_code = mb.inter.sub_type[seq_part];
    if (mb.info.kind == MB_B) begin
      unique case (sub_shape_code)
        4'd1: begin
          sub_shape = 2'd0;
          sub_pred  = 2'b01;
        end
        4'd2: begin
          sub_shape = 2'd0;
          sub_pred  = 2'b10;
        end
        4'd3: begin
          sub_shape = 2'd0;
          sub_pred  = 2'b11;
        end
        4'd4: begin
          sub_shape = 2'd1;
          sub_pred  = 2'b01;
        end
        4'd5: begin
          sub_shape = 2'd2;
          sub_pred  = 2'b01;
        end
        4'd6: begin
          sub_shape = 2'd1;
          sub_pred  = 2'b10;
        end
        4'd7: begin
          sub_shape = 2'd2;
          sub_pred  = 2'b10;
        end
        4'd8: begin
          sub_shape = 2'd1;
          sub_pred  = 2'b11;
        end
        4'd9: begin
          sub_shape = 2'd2;
          sub_pred  = 2'b11;
        end
        4'd10: begin
          sub_shape = 2'd3;
          sub_pred  = 2'b01;
        end
        4'd11: begin
          sub_shape = 2'd3;
          sub_pred  = 2'b10;
        end
        4'd12: begin
          sub_shape = 2'd3;
          sub_pred  = 2'b11;
        end
        default: begin
          sub_shape = 2'd0;
          sub_pred  = 2'b01;
        end
      endcase
    end else begin
      sub_shape = sub_shape_code[1:0];
    end
  end

  // lists of a partition
  logic [1:0] part_pred;

  always_comb begin
    part_pred = 2'b01;
    if (mb.info.kind == MB_B) begin
      unique case (mb.inter.sub_type[seq_part])
        4'd2: part_pred = 2'b10;
        4'd3: part_pred = 2'b11;
        default: part_pred = 2'b01;
      endcase
    end
  end

  always_comb begin
    op_kind = OP_PART;
    op_x = 2'd0;
    op_y = 2'd0;
    op_w = 3'd4;
    op_h = 3'd4;
    op_shape = 2'd0;
    op_pred = 2'b01;
    op_last = 1'b0;
    if (seq_setup) begin
      op_kind = OP_SETUP;
      op_pred = 2'b11;
    end else if (mb.info.kind == MB_P_SKIP) begin
      op_kind = OP_SKIP;
      op_last = 1'b1;
    end else if (quad_direct[seq_part]) begin
      op_kind = direct_spatial ? OP_SPATIAL : OP_TEMPORAL;
      op_x = {seq_part[0], seq_sub[0]};
      op_y = {seq_part[1], seq_sub[1]};
      op_w = 3'd1;
      op_h = 3'd1;
      op_last = (seq_part == 2'd3) &&
          (direct_spatial || cfg_direct_8x8_inference || (seq_sub == 2'd3));
    end else if (mb.inter.partition == 2'd3) begin
      op_x = {seq_part[0], (sub_shape == 2'd2 || sub_shape == 2'd3) ? seq_sub[0] : 1'b0};
      op_y = {
        seq_part[1], (sub_shape == 2'd1) ? seq_sub[0] : (sub_shape == 2'd3) ? seq_sub[1] : 1'b0
      };
      op_w = (sub_shape[1]) ? 3'd1 : 3'd2;
      op_h = (sub_shape == 2'd1 || sub_shape == 2'd3) ? 3'd1 : 3'd2;
      op_pred = sub_pred;
      op_last = (seq_part == 2'd3) && ({2'b0, seq_sub} == SUB_COUNT[sub_shape] - 4'd1);
    end else begin
      op_x = (mb.inter.partition == 2'd2) ? {seq_part[0], 1'b0} : 2'd0;
      op_y = (mb.inter.partition == 2'd1) ? {seq_part[0], 1'b0} : 2'd0;
      op_w = (mb.inter.partition == 2'd2) ? 3'd2 : 3'd4;
      op_h = (mb.inter.partition == 2'd1) ? 3'd2 : 3'd4;
      op_shape = mb.inter.partition;
      op_pred = part_pred;
      op_last = (seq_part == part_count);
    end
  end

  // last sub-block of the quadrant
  always_comb begin
    next_sub_limit = 2'd0;
    if (quad_direct[seq_part]) begin
      next_sub_limit = (!direct_spatial && !cfg_direct_8x8_inference) ? 2'd3 : 2'd0;
    end else if (mb.inter.partition == 2'd3) begin
      next_sub_limit = 2'(SUB_COUNT[sub_shape] - 4'd1);
    end
  end

endmodule
