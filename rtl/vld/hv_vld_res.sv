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

  localparam int unsigned PREFIXES = 16;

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
  logic [PREFIXES:0] head_is;
  logic [4:0] value_zeros;
  logic [PREFIXES:0] value_is;
  logic step;

  // the head zero count comes twice, the copy in ue_len takes the loads outside the code length
  assign head_zeros = view.zeros[0];
  assign value_zeros = view.ue_len[5:1];
  assign step = job_valid && view_valid;

  always_comb begin
    for (int prefix = 0; prefix <= PREFIXES; prefix++) begin
      head_is[prefix]  = (head_zeros == 5'(prefix));
      value_is[prefix] = (value_zeros == 5'(prefix));
    end
  end

  // coeff_token with the trailing one signs behind it, decoded for every head prefix and picked
  // by the prefix of the view
  logic [PREFIXES:0] token_valid_at;
  logic [PREFIXES:0][4:0] token_len_at;
  logic [PREFIXES:0][4:0] token_total_at;
  logic [PREFIXES:0][1:0] token_ones_at;
  logic [PREFIXES:0][5:0] token_bits_at;

  for (genvar prefix = 0; prefix <= PREFIXES; prefix++) begin : g_token
    hv_vld_coeff_token u_coeff_token (
        .nc_class     (job_nc_class),
        .head_zeros   (5'(prefix)),
        .head         (view.window[63:48]),
        .code_valid   (token_valid_at[prefix]),
        .code_len     (token_len_at[prefix]),
        .total_coeff  (token_total_at[prefix]),
        .trailing_ones(token_ones_at[prefix])
    );

    assign token_bits_at[prefix] = token_valid_at[prefix]
        ? {1'b0, token_len_at[prefix]} + {4'b0000, token_ones_at[prefix]} : 6'd1;
  end

  logic token_valid;
  logic [4:0] token_len;
  logic [4:0] token_total;
  logic [1:0] token_ones;
  logic [5:0] token_bits;

  always_comb begin
    token_valid = 1'b0;
    token_len   = '0;
    token_total = '0;
    token_ones  = '0;
    token_bits  = '0;
    for (int prefix = 0; prefix <= PREFIXES; prefix++) begin
      if (value_is[prefix]) begin
        token_valid = token_valid | token_valid_at[prefix];
        token_len   = token_len | token_len_at[prefix];
        token_total = token_total | token_total_at[prefix];
        token_ones  = token_ones | token_ones_at[prefix];
      end
      if (head_is[prefix]) begin
        token_bits = token_bits | token_bits_at[prefix];
      end
    end
  end

  logic [2:0] sign_bits;
  assign sign_bits = 3'(view.window[63:0] << token_len >> 61);

  // level_prefix and level_suffix, two levels when the second fits behind the first
  logic first_level;
  logic pair_allowed;
  logic [5:0] level_bits;
  logic pair_take;
  logic signed [COEF_W-1:0] level_value;
  logic level_in_range;
  logic [2:0] next_suffix_len;
  logic signed [COEF_W-1:0] pair_value;
  logic [2:0] pair_next_suffix_len;

  assign first_level  = (index == {2'b00, ones}) && (ones != 2'd3);
  assign pair_allowed = (state == RES_LEVEL) && ({1'b0, index} + 5'd1 < total);

  hv_vld_level u_level (
      .escape              (state == RES_ESCAPE),
      .suffix_len          (suffix_len),
      .first_level         (first_level),
      .pair_allowed        (pair_allowed),
      .window              (view.window),
      .zeros               (view.zeros),
      .value_zeros         (value_zeros),
      .code_bits           (level_bits),
      .pair_take           (pair_take),
      .level_value         (level_value),
      .level_in_range      (level_in_range),
      .next_suffix_len     (next_suffix_len),
      .pair_value          (pair_value),
      .pair_next_suffix_len(pair_next_suffix_len)
  );

  // total_zeros at the head
  logic zeros_valid;
  logic [3:0] zeros_len;
  logic [3:0] zeros_value;

  hv_vld_total_zeros u_total_zeros (
      .chroma_dc  (job.max_coeff == 5'd4),
      .total_coeff(total[3:0]),
      .head       (view.window[63:55]),
      .code_valid (zeros_valid),
      .code_len   (zeros_len),
      .total_zeros(zeros_value)
  );

  // run_before, with the zero runs ahead of it or a second code behind it
  logic [5:0] run_bits;
  logic batch_all;
  logic [4:0] runs_left;
  logic [4:0] zero_runs;
  logic run_valid;
  logic [3:0] run_value;
  logic [4:0] run_skip;
  logic second_take;
  logic [3:0] second_value;
  logic [4:0] second_position;

  assign runs_left = total - 5'd1 - {1'b0, index};

  hv_vld_runs u_runs (
      .zeros_left  (zeros_left),
      .runs_left   (runs_left),
      .second_room ((state == RES_RUN) && ({1'b0, index} + 5'd3 < total)),
      .window      (view.window),
      .zeros       (view.zeros),
      .code_bits   (run_bits),
      .batch_all   (batch_all),
      .zero_runs   (zero_runs),
      .run_valid   (run_valid),
      .run_value   (run_value),
      .run_skip    (run_skip),
      .second_take (second_take),
      .second_value(second_value)
  );

  assign second_position = position - 5'd1 - {1'b0, run_value};

  // decoding step
  logic [5:0] bits;
  logic done;
  logic error;
  place_op_t op_next;
  logic op_next_valid;
  logic [4:0] first_position;
  logic [4:0] run_index;
  logic [4:0] next_position;

  assign first_position = {4'b0000, job.start} + total + {1'b0, zeros_value} - 1'b1;
  assign run_index = {1'b0, index} + zero_runs + 5'd1;
  assign next_position = position - 5'd1 - run_skip;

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
        bits  = token_bits;
        error = !token_valid || (token_total > job.max_coeff);
        if (token_total == '0) begin
          done = 1'b1;
          op_next_valid = 1'b1;
          op_next.last = 1'b1;
        end
      end
      RES_LEVEL, RES_ESCAPE: begin
        bits = level_bits;
        if (state == RES_LEVEL && value_zeros == 5'd16) begin
          error = 1'b0;
        end else begin
          error = (state == RES_ESCAPE && value_zeros > 5'd3) || !level_in_range;
          if ({1'b0, index} + (pair_take ? 5'd2 : 5'd1) == total && total == job.max_coeff) begin
            done = 1'b1;
            op_next_valid = 1'b1;
            op_next.last = 1'b1;
            op_next.coded = 1'b1;
            op_next.upper = '{
                valid: 1'b1,
                base: total - 1'b1 + {4'b0000, job.start},
                low: {4'b0000, job.start},
                high: total - 1'b1 + {4'b0000, job.start}
            };
          end
        end
      end
      RES_ZEROS: begin
        bits  = zeros_valid ? {2'b00, zeros_len} : 6'd1;
        error = !zeros_valid || ({1'b0, total} + {2'b00, zeros_value} > {1'b0, job.max_coeff});
        if (zeros_value == '0 || total == 5'd1) begin
          done = 1'b1;
          op_next_valid = 1'b1;
          op_next.last = 1'b1;
          op_next.coded = 1'b1;
          op_next.upper = '{
              valid: 1'b1,
              base: first_position,
              low: first_position - total + 1'b1,
              high: first_position
          };
        end
      end
      default: begin
        // levels index to index + zero_runs sit at consecutive positions
        op_next_valid = 1'b1;
        op_next.upper = '{
            valid: 1'b1,
            base: position + {1'b0, index},
            low: position - zero_runs,
            high: position
        };
        bits = run_bits;
        if (batch_all) begin
          done = 1'b1;
        end else if (second_take) begin
          op_next.lower = '{
              valid: 1'b1,
              base: second_position + {1'b0, index} + 5'd1,
              low: second_position,
              high: second_position
          };
        end else begin
          error = !run_valid || (run_value > zeros_left);
          done = (run_value == zeros_left) || (run_index + 5'd1 == total);
          op_next.lower = '{
              valid: done,
              base: next_position + run_index,
              low: next_position + run_index + 5'd1 - total,
              high: next_position
          };
        end
        op_next.last  = done;
        op_next.coded = done;
      end
    endcase
  end

  // an invalid code is discarded with the slice, its length only has to stay legal, and every
  // length above is kept within 1 to 32 where it is formed so the sum leaves without a clamp
  assign consume_valid = step;
  assign consume_bits = bits;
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
            if (state == RES_LEVEL && value_zeros == 5'd16) begin
              state <= RES_ESCAPE;
            end else if (pair_take) begin
              suffix_len <= pair_next_suffix_len;
              index <= index + 4'd2;
              state <= ({1'b0, index} + 5'd2 == total) ? RES_ZEROS : RES_LEVEL;
            end else begin
              suffix_len <= next_suffix_len;
              index <= index + 1'b1;
              state <= ({1'b0, index} + 5'd1 == total) ? RES_ZEROS : RES_LEVEL;
            end
          end
          RES_ZEROS: begin
            zeros_left <= zeros_value;
            position <= first_position;
            index <= '0;
            state <= RES_RUN;
          end
          default: begin
            if (second_take) begin
              zeros_left <= zeros_left - run_value - second_value;
              position <= second_position - 5'd1 - {1'b0, second_value};
              index <= index + 4'd2;
            end else begin
              zeros_left <= zeros_left - run_value;
              position <= next_position;
              index <= 4'(run_index);
            end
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
                 && value_zeros == 5'd16)) begin
      levels[index] <= level_value;
      if (pair_take) begin
        levels[index+1'b1] <= pair_value;
      end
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
                         view.overrun, view.ue_valid, view.ue_len[0], view.ue_value, view.se_value,
                         view.zeros[VIEW_ZERO_OFFSETS-1:1]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
