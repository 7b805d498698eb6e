module hv_vld_res
  import hv_pkg::*;
  import hv_vld_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,

    input  logic           job_valid,
    input  res_job_t       job,
    input  logic     [2:0] job_nc_class,
    output logic           job_done,
    output logic           tc_valid,
    output logic     [4:0] tc,
    output logic           res_error,

    input  logic            view_valid,
    input  bsf_view_t       view,
    output logic            consume_valid,
    output logic      [5:0] consume_bits,

    output logic                         op_valid,
    output place_op_t                    op,
    output logic      [15:0][COEF_W-1:0] levels
);

  localparam int unsigned LEVEL_CODE_W = 18;

  typedef enum logic [2:0] {
    RES_TOKEN,
    RES_LEVEL,
    RES_ESCAPE,
    RES_ZEROS,
    RES_RUN
  } res_state_e;

  res_state_e state;
  logic [4:0] total;
  logic [1:0] ones;
  logic [3:0] index;
  logic [2:0] suffix_len;
  logic [3:0] zeros_left;
  logic [4:0] position;

  logic [4:0] head_zeros;
  logic step;

  assign head_zeros = view.ue_len[5:1];
  assign step = job_valid && view_valid;

  // coeff_token with the trailing one signs behind it
  logic token_valid;
  logic [4:0] token_len;
  logic [4:0] token_total;
  logic [1:0] token_ones;

  hv_vld_coeff_token u_coeff_token (
      .nc_class     (job_nc_class),
      .head_zeros   (head_zeros),
      .head         (view.window[63:48]),
      .code_valid   (token_valid),
      .code_len     (token_len),
      .total_coeff  (token_total),
      .trailing_ones(token_ones)
  );

  logic [2:0] sign_bits;
  assign sign_bits = 3'(view.window[63:0] << token_len >> 61);

  // level_prefix and level_suffix
  logic [4:0] prefix;
  logic [4:0] level_size;
  logic [5:0] level_len;
  logic [15:0] suffix;
  logic [LEVEL_CODE_W-1:0] level_code;
  logic [LEVEL_CODE_W-1:0] level_magnitude;
  logic signed [COEF_W-1:0] level_value;
  logic level_in_range;
  logic [2:0] next_suffix_len;
  logic [15:0] after_prefix;

  always_comb begin
    if (state == RES_ESCAPE) begin
      prefix = 5'd16 + head_zeros;
      level_size = prefix - 5'd3;
    end else begin
      prefix = head_zeros;
      if (head_zeros == 5'd14 && suffix_len == '0) begin
        level_size = 5'd4;
      end else if (head_zeros == 5'd15) begin
        level_size = 5'd12;
      end else begin
        level_size = {2'b00, suffix_len};
      end
    end
    level_len = {1'b0, head_zeros} + 6'd1 + {1'b0, level_size};
    after_prefix = 16'(view.window << (head_zeros + 1'b1) >> 48);
    suffix = after_prefix >> (5'd16 - level_size);

    level_code = LEVEL_CODE_W'(((prefix >= 5'd15) ? 5'd15 : prefix)) << suffix_len;
    level_code = level_code + LEVEL_CODE_W'(suffix);
    if (prefix >= 5'd15 && suffix_len == '0) begin
      level_code = level_code + LEVEL_CODE_W'(15);
    end
    if (prefix >= 5'd16) begin
      level_code = level_code + (LEVEL_CODE_W'(1) << (prefix - 5'd3)) - LEVEL_CODE_W'(4096);
    end
    if (index == {2'b00, ones} && ones != 2'd3) begin
      level_code = level_code + LEVEL_CODE_W'(2);
    end

    // even codes are positive, odd codes negative
    level_magnitude = (level_code + LEVEL_CODE_W'(2) - LEVEL_CODE_W'(level_code[0])) >> 1;
    level_in_range = level_code[0] ? (level_magnitude <= LEVEL_CODE_W'(32768))
                                   : (level_magnitude <= LEVEL_CODE_W'(32767));
    level_value = level_code[0] ? COEF_W'(-level_magnitude) : COEF_W'(level_magnitude);

    next_suffix_len = (suffix_len == '0) ? 3'd1 : suffix_len;
    if (level_magnitude > (LEVEL_CODE_W'(3) << (next_suffix_len - 1'b1)) && next_suffix_len < 3'd6) begin
      next_suffix_len = next_suffix_len + 1'b1;
    end
  end

  // total_zeros and run_before
  logic zeros_valid;
  logic [3:0] zeros_len;
  logic [3:0] zeros_value;
  logic run_valid;
  logic [3:0] run_len;
  logic [3:0] run_value;

  hv_vld_total_zeros u_total_zeros (
      .chroma_dc  (job.max_coeff == 5'd4),
      .total_coeff(total[3:0]),
      .head       (view.window[63:55]),
      .code_valid (zeros_valid),
      .code_len   (zeros_len),
      .total_zeros(zeros_value)
  );

  hv_vld_run_before u_run_before (
      .zeros_left(zeros_left),
      .head_zeros(head_zeros),
      .head      (view.window[63:61]),
      .code_valid(run_valid),
      .code_len  (run_len),
      .run_before(run_value)
  );

  // decoding step
  logic [5:0] bits;
  logic done;
  logic error;
  place_op_t op_next;
  logic op_next_valid;
  logic [4:0] first_position;
  logic [4:0] next_position;

  assign first_position = {4'b0000, job.start} + total + {1'b0, zeros_value} - 1'b1;
  assign next_position  = position - 5'd1 - {1'b0, run_value};

  always_comb begin
    bits = '0;
    done = 1'b0;
    error = 1'b0;
    op_next_valid = 1'b0;
    op_next = '0;
    op_next.bank = job.bank;
    op_next.blk = job.blk;
    op_next.scan = job.scan;
    op_next.sub = job.sub;
    unique case (state)
      RES_TOKEN: begin
        bits  = {1'b0, token_len} + {4'b0000, token_ones};
        error = !token_valid || (token_total > job.max_coeff);
        if (token_total == '0) begin
          done = 1'b1;
          op_next_valid = 1'b1;
          op_next.last = 1'b1;
        end
      end
      RES_LEVEL: begin
        if (head_zeros == 5'd16) begin
          bits = 6'd16;
        end else begin
          bits  = level_len;
          error = !level_in_range;
          if ({1'b0, index} == total - 1'b1 && total == job.max_coeff) begin
            done = 1'b1;
            op_next_valid = 1'b1;
            op_next.last = 1'b1;
            op_next.coded = 1'b1;
            op_next.range_valid = 1'b1;
            op_next.range_base = total - 1'b1 + {4'b0000, job.start};
            op_next.range_low = {4'b0000, job.start};
            op_next.range_high = op_next.range_base;
          end
        end
      end
      RES_ESCAPE: begin
        bits  = level_len;
        error = (head_zeros > 5'd3) || !level_in_range;
        if ({1'b0, index} == total - 1'b1 && total == job.max_coeff) begin
          done = 1'b1;
          op_next_valid = 1'b1;
          op_next.last = 1'b1;
          op_next.coded = 1'b1;
          op_next.range_valid = 1'b1;
          op_next.range_base = total - 1'b1 + {4'b0000, job.start};
          op_next.range_low = {4'b0000, job.start};
          op_next.range_high = op_next.range_base;
        end
      end
      RES_ZEROS: begin
        bits  = {2'b00, zeros_len};
        error = !zeros_valid || ({1'b0, total} + {2'b00, zeros_value} > {1'b0, job.max_coeff});
        if (zeros_value == '0 || total == 5'd1) begin
          done = 1'b1;
          op_next_valid = 1'b1;
          op_next.last = 1'b1;
          op_next.coded = 1'b1;
          op_next.range_valid = 1'b1;
          op_next.range_base = first_position;
          op_next.range_low = first_position - total + 1'b1;
          op_next.range_high = first_position;
        end
      end
      default: begin
        bits = {2'b00, run_len};
        error = !run_valid || (run_value > zeros_left);
        op_next_valid = 1'b1;
        op_next.single_valid = 1'b1;
        op_next.single_pos = position;
        op_next.single_value = levels[index];
        if (run_value == zeros_left || {1'b0, index} + 5'd2 == total) begin
          done = 1'b1;
          op_next.last = 1'b1;
          op_next.coded = 1'b1;
          op_next.range_valid = 1'b1;
          op_next.range_base = next_position + {1'b0, index} + 1'b1;
          op_next.range_low = next_position + {1'b0, index} + 5'd2 - total;
          op_next.range_high = next_position;
        end
      end
    endcase
  end

  // an invalid code is discarded with the slice, its length only has to stay legal
  assign consume_valid = step;
  assign consume_bits = (bits == '0) ? 6'd1 : (bits > 6'd32) ? 6'd32 : bits;
  assign job_done = step && (done || error);
  assign res_error = step && error;
  assign tc_valid = step && (state == RES_TOKEN);
  assign tc = token_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= RES_TOKEN;
      total <= '0;
      ones <= '0;
      index <= '0;
      suffix_len <= '0;
      zeros_left <= '0;
      position <= '0;
    end else if (abort) begin
      state <= RES_TOKEN;
    end else if (step) begin
      if (done || error) begin
        state <= RES_TOKEN;
      end else begin
        unique case (state)
          RES_TOKEN: begin
            total <= token_total;
            ones <= token_ones;
            index <= 4'(token_ones);
            suffix_len <= (token_total > 5'd10 && token_ones != 2'd3) ? 3'd1 : 3'd0;
            if (token_total == {3'b000, token_ones}) begin
              state <= RES_ZEROS;
            end else begin
              state <= RES_LEVEL;
            end
          end
          RES_LEVEL, RES_ESCAPE: begin
            if (state == RES_LEVEL && head_zeros == 5'd16) begin
              state <= RES_ESCAPE;
            end else begin
              suffix_len <= next_suffix_len;
              index <= index + 1'b1;
              state <= ({1'b0, index} == total - 1'b1) ? RES_ZEROS : RES_LEVEL;
            end
          end
          RES_ZEROS: begin
            zeros_left <= zeros_value;
            position <= first_position;
            index <= '0;
            state <= RES_RUN;
          end
          default: begin
            zeros_left <= zeros_left - run_value;
            position <= next_position;
            index <= index + 1'b1;
          end
        endcase
      end
    end
  end

  // levels in decoding order, the trailing ones first
  always_ff @(posedge clk) begin
    if (step && state == RES_TOKEN) begin
      for (int one = 0; one < 3; one++) begin
        levels[one] <= sign_bits[2-one] ? COEF_W'(-1) : COEF_W'(1);
      end
    end else if (step && (state == RES_LEVEL || state == RES_ESCAPE) && !(state == RES_LEVEL
                 && head_zeros == 5'd16)) begin
      levels[index] <= level_value;
    end
  end

  // placement operations run one cycle behind
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= step && !error && !abort && op_next_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      op <= op_next;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_view;
  assign unused_view = ^{view.bit_pos, view.bits_left, view.bits_left_exact, view.trailing,
                         view.overrun, view.ue_valid, view.ue_value, view.se_value};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
