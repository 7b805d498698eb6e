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
  localparam logic [5:0] MAX_BITS = 6'd32;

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

  function automatic logic [4:0] leading_zeros(input logic [15:0] bits);
    logic [4:0] count;
    count = 5'd16;
    for (int b = 0; b < 16; b++) begin
      if (bits[b]) begin
        count = 5'(15 - b);
      end
    end
    return count;
  endfunction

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

  // leading zeros and the end of a prefix at every offset a first element can end at, so a second
  // element costs a select instead of a shift and a count
  localparam int unsigned OFFSETS = 31;
  logic [OFFSETS-1:0][4:0] zeros_at;
  logic [OFFSETS-1:0][5:0] prefix_end_at;

  always_comb begin
    for (int offset = 0; offset < OFFSETS; offset++) begin
      zeros_at[offset] = leading_zeros(view.window[63-offset-:16]);
      prefix_end_at[offset] = 6'(offset) + {1'b0, zeros_at[offset]} + 6'd1;
    end
  end

  // level_prefix and level_suffix at the head
  logic [4:0] prefix;
  logic [4:0] level_size;
  logic [5:0] level_len;
  logic [5:0] level_bits;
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
    level_bits = (level_len > MAX_BITS) ? MAX_BITS : level_len;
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

  // second level behind the first, taken when its prefix is below 15 and both fit in 32 bits
  logic [31:0] pair_head;
  logic [4:0] pair_zeros;
  logic [15:0] pair_after;
  logic [2:0] pair_short_len;
  logic pair_long;
  logic first_level;
  logic [5:0] pair_end;
  logic [1:0][9:0] pair_code_of;
  logic [1:0][5:0] pair_bits_of;
  logic [5:0] pair_bits;
  logic [9:0] pair_code;
  logic signed [COEF_W-1:0] pair_value;
  logic [2:0] pair_suffix_len;
  logic [2:0] pair_next_suffix_len;
  logic pair_take;

  // both suffix lengths the first level can leave behind are decoded, and its prefix picks one
  // early because the code reaches three times the suffix size from prefix 3 on, or from prefix 2
  // for a first level with its bonus of two
  always_comb begin
    pair_head = 32'(view.window << level_len >> 32);
    pair_zeros = (level_len < 6'(OFFSETS)) ? zeros_at[level_len[4:0]] : 5'd16;
    pair_end = (level_len < 6'(OFFSETS)) ? prefix_end_at[level_len[4:0]] : 6'd63;
    pair_after = 16'(pair_head << (pair_zeros + 1'b1) >> 16);
    pair_short_len = (suffix_len == '0) ? 3'd1 : suffix_len;
    first_level = (index == {2'b00, ones}) && (ones != 2'd3);
    pair_long = (suffix_len < 3'd6) && ((head_zeros >= 5'd3) || (first_level && head_zeros == 5'd2));
    if (suffix_len == '0) begin
      pair_long = (head_zeros >= (first_level ? 5'd4 : 5'd6));
    end
    for (int extra = 0; extra < 2; extra++) begin
      logic [2:0] size;
      size = pair_short_len + 3'(extra);
      pair_code_of[extra] = (10'(pair_zeros) << size) | 10'(pair_after >> (5'd16 - {2'b00, size}));
      pair_bits_of[extra] = pair_end + {3'b000, size};
    end
    pair_code = pair_code_of[pair_long];
    pair_bits = pair_bits_of[pair_long];
    pair_suffix_len = pair_short_len + 3'(pair_long);

    // even codes are positive, odd codes negative
    pair_value = COEF_W'(pair_code[9:1]) + COEF_W'(1);
    if (pair_code[0]) begin
      pair_value = -pair_value;
    end
    pair_next_suffix_len = pair_suffix_len;
    if (pair_zeros >= 5'd3 && pair_suffix_len < 3'd6) begin
      pair_next_suffix_len = pair_suffix_len + 1'b1;
    end
    pair_take = (state == RES_LEVEL) && (head_zeros < 5'd16) && ({1'b0, index} + 5'd1 < total)
        && (pair_zeros < 5'd15) && (pair_bits <= MAX_BITS);
  end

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

  // total_zeros behind a last level that is read alone
  logic tail_zeros_valid;
  logic [3:0] tail_zeros_len;
  logic [3:0] tail_zeros_value;
  logic [4:0] tail_position;
  logic tail_take;

  hv_vld_total_zeros u_tail_zeros (
      .chroma_dc  (job.max_coeff == 5'd4),
      .total_coeff(total[3:0]),
      .head       (9'(view.window << level_len >> 55)),
      .code_valid (tail_zeros_valid),
      .code_len   (tail_zeros_len),
      .total_zeros(tail_zeros_value)
  );

  assign tail_position = {4'b0000, job.start} + total + {1'b0, tail_zeros_value} - 1'b1;

  // a level of at most 16 bits leaves room for any total_zeros code
  assign tail_take = (state == RES_LEVEL) && (level_len <= 6'd16) && ({1'b0, index} + 5'd1 == total)
      && (total < job.max_coeff) && tail_zeros_valid;

  // zero runs ahead of a run code are taken together, their code is 1, 11 or 111 by zeros left
  logic [4:0] runs_left;
  logic [4:0] head_ones;
  logic [4:0] zero_runs;
  logic [4:0] batch_bits;
  logic [4:0] head_bits;
  logic batch_all;
  logic [15:0] run_head;

  function automatic logic [4:0] thirds(input logic [4:0] count);
    logic [4:0] result;
    result = '0;
    for (int third = 3; third <= 16; third += 3) begin
      if (count >= 5'(third)) begin
        result = result + 5'd1;
      end
    end
    return result;
  endfunction

  function automatic logic [4:0] zero_run_bits(input logic [4:0] runs);
    if (zeros_left <= 4'd2) begin
      return runs;
    end else if (zeros_left <= 4'd6) begin
      return runs << 1;
    end
    return (runs << 1) + runs;
  endfunction

  // the run code behind the zero runs is located from the uncut count, which only differs when
  // no run code is read
  always_comb begin
    runs_left = total - 5'd1 - {1'b0, index};
    head_ones = leading_zeros(~view.window[63:48]);
    if (zeros_left <= 4'd2) begin
      zero_runs = head_ones;
    end else if (zeros_left <= 4'd6) begin
      zero_runs = head_ones >> 1;
    end else begin
      zero_runs = thirds(head_ones);
    end
    head_bits = zero_run_bits(zero_runs);
    run_head  = 16'(view.window << head_bits >> 48);
    batch_all = (zero_runs >= runs_left);
    if (batch_all) begin
      zero_runs = runs_left;
    end
    batch_bits = zero_run_bits(zero_runs);
  end

  logic run_valid;
  logic [3:0] run_len;
  logic [3:0] run_value;

  hv_vld_run_before u_run_before (
      .zeros_left(zeros_left),
      .head_zeros(zeros_at[head_bits]),
      .head      (run_head[15:13]),
      .code_valid(run_valid),
      .code_len  (run_len),
      .run_before(run_value)
  );

  // two run codes in a row at the head while at most six zeros are left, taken only when the
  // block goes on behind them, so the second level is the lower range of the operation; they
  // are read from the head itself to keep the zero-run count off this path
  logic head_run_valid;
  logic [3:0] head_run_len;
  logic [3:0] head_run_value;
  logic [2:0] second_head;
  logic [3:0] second_zeros_left;
  logic second_valid;
  logic [3:0] second_len;
  logic [3:0] second_value;
  logic no_zero_run;
  logic [4:0] second_position;
  logic second_take;

  hv_vld_run_before u_head_run (
      .zeros_left(zeros_left),
      .head_zeros(head_zeros),
      .head      (view.window[63:61]),
      .code_valid(head_run_valid),
      .code_len  (head_run_len),
      .run_before(head_run_value)
  );

  always_comb begin
    unique case (head_run_len)
      4'd1: second_head = view.window[62:60];
      4'd2: second_head = view.window[61:59];
      default: second_head = view.window[60:58];
    endcase
    second_zeros_left = zeros_left - head_run_value;
    no_zero_run = (zeros_left <= 4'd2) ? !view.window[63] : !(view.window[63] && view.window[62]);
    second_position = position - 5'd1 - {1'b0, head_run_value};
  end

  hv_vld_run_before u_second_run (
      .zeros_left(second_zeros_left),
      .head_zeros(5'd0),
      .head      (second_head),
      .code_valid(second_valid),
      .code_len  (second_len),
      .run_before(second_value)
  );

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
  assign next_position = position - zero_runs - 5'd1 - {1'b0, run_value};
  assign second_take = (state == RES_RUN) && (zeros_left <= 4'd6) && no_zero_run && head_run_valid
      && (head_run_value < zeros_left) && ({1'b0, index} + 5'd3 < total) && second_valid
      && (second_value < second_zeros_left);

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
        bits  = token_valid ? {1'b0, token_len} + {4'b0000, token_ones} : 6'd1;
        error = !token_valid || (token_total > job.max_coeff);
        if (token_total == '0) begin
          done = 1'b1;
          op_next_valid = 1'b1;
          op_next.last = 1'b1;
        end
      end
      RES_LEVEL, RES_ESCAPE: begin
        if (state == RES_LEVEL && head_zeros == 5'd16) begin
          bits = 6'd16;
        end else if (tail_take) begin
          bits = level_len + {2'b00, tail_zeros_len};
          error = !level_in_range || ({1'b0, total} + {2'b00, tail_zeros_value} > {1'b0, job.max_coeff});
          if (tail_zeros_value == '0 || total == 5'd1) begin
            done = 1'b1;
            op_next_valid = 1'b1;
            op_next.last = 1'b1;
            op_next.coded = 1'b1;
            op_next.upper = '{
                valid: 1'b1,
                base: tail_position,
                low: tail_position - total + 1'b1,
                high: tail_position
            };
          end
        end else begin
          bits  = pair_take ? pair_bits : level_bits;
          error = (state == RES_ESCAPE && head_zeros > 5'd3) || !level_in_range;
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
        if (batch_all) begin
          bits = {1'b0, batch_bits};
          done = 1'b1;
        end else if (second_take) begin
          bits = {2'b00, head_run_len} + {2'b00, second_len};
          op_next.lower = '{
              valid: 1'b1,
              base: second_position + {1'b0, index} + 5'd1,
              low: second_position,
              high: second_position
          };
        end else begin
          bits = {1'b0, batch_bits} + (run_valid ? {2'b00, run_len} : 6'd1);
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
            if (state == RES_LEVEL && head_zeros == 5'd16) begin
              state <= RES_ESCAPE;
            end else if (tail_take) begin
              zeros_left <= tail_zeros_value;
              position <= tail_position;
              index <= '0;
              state <= RES_RUN;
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
              zeros_left <= second_zeros_left - second_value;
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
                 && head_zeros == 5'd16)) begin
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
                         view.overrun, view.ue_valid, view.ue_value, view.se_value, run_head[12:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
