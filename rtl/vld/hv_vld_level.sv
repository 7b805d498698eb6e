module hv_vld_level
  import hv_pkg::*;
(
    input logic       escape,
    input logic [2:0] suffix_len,
    input logic       first_level,
    input logic       pair_allowed,

    input logic [63:0] window,
    input logic [VIEW_ZERO_OFFSETS-1:0][4:0] zeros,
    input logic [4:0] value_zeros,

    output logic        [       5:0] code_bits,
    output logic                     pair_take,
    output logic signed [COEF_W-1:0] level_value,
    output logic                     level_in_range,
    output logic        [       2:0] next_suffix_len,
    output logic signed [COEF_W-1:0] pair_value,
    output logic        [       2:0] pair_next_suffix_len
);

  localparam int unsigned LEVEL_CODE_W = 18;
  localparam int unsigned PREFIXES = 16;
  localparam logic [5:0] MAX_BITS = 6'd32;

  logic [4:0] head_zeros;
  logic [PREFIXES:0] head_is;

  assign head_zeros = zeros[0];

  always_comb begin
    for (int prefix = 0; prefix <= PREFIXES; prefix++) begin
      head_is[prefix] = (head_zeros == 5'(prefix));
    end
  end

  // suffix size and code length of the first level for every prefix it can have
  logic [PREFIXES-1:0][4:0] size_at;
  logic [PREFIXES-1:0][5:0] len_at;

  always_comb begin
    for (int prefix = 0; prefix < PREFIXES; prefix++) begin
      if (escape) begin
        size_at[prefix] = 5'(13 + prefix);
      end else if (prefix == 14 && suffix_len == '0) begin
        size_at[prefix] = 5'd4;
      end else if (prefix == 15) begin
        size_at[prefix] = 5'd12;
      end else begin
        size_at[prefix] = {2'b00, suffix_len};
      end
      len_at[prefix] = 6'(prefix + 1) + {1'b0, size_at[prefix]};
    end
  end

  // second level behind the first. Its prefix is read from the zero counts at the offset the
  // first prefix gives, which below prefix 14 is the prefix plus a fixed step, so the counts are
  // shifted once by the suffix length. The first magnitude only matters through its prefix,
  // because the code reaches three times the suffix size from prefix 3 on, or from prefix 2 for
  // a first level with its bonus of two.
  logic [2:0] pair_short_len;
  logic [PREFIXES-1:0] long_at;
  logic [PREFIXES-1:0][5:0] reach_at;
  logic [PREFIXES-1:0][4:0] second_zeros_at;
  logic [PREFIXES-1:0][4:0] zeros_behind;
  logic [PREFIXES-1:0][5:0] end_at;
  logic [PREFIXES-1:0] fits_at;
  logic [PREFIXES-1:0][5:0] bits_at;

  assign pair_short_len = (suffix_len == '0) ? 3'd1 : suffix_len;

  always_comb begin
    for (int prefix = 0; prefix < PREFIXES; prefix++) begin
      if (suffix_len == '0) begin
        long_at[prefix] = (prefix >= (first_level ? 4 : 6));
      end else begin
        long_at[prefix] = (suffix_len < 3'd6) && ((prefix >= 3) || (first_level && prefix == 2));
      end
      reach_at[prefix] = len_at[prefix] + 6'd1 + {3'b000, pair_short_len} + 6'(long_at[prefix]);
      zeros_behind[prefix] = zeros[5'(prefix+1)+{2'b00, suffix_len}];
      if (prefix == 15) begin
        second_zeros_at[prefix] = zeros[28];
      end else if (prefix == 14 && suffix_len == '0) begin
        second_zeros_at[prefix] = zeros[19];
      end else begin
        second_zeros_at[prefix] = zeros_behind[prefix];
      end
      end_at[prefix] = reach_at[prefix] + {1'b0, second_zeros_at[prefix]};
      fits_at[prefix] = pair_allowed && !escape && (len_at[prefix] < 6'd31)
          && (reach_at[prefix] <= MAX_BITS) && (second_zeros_at[prefix] < 5'd15)
          && ({1'b0, second_zeros_at[prefix]} <= MAX_BITS - reach_at[prefix]);
      if (fits_at[prefix]) begin
        bits_at[prefix] = end_at[prefix];
      end else if (len_at[prefix] > MAX_BITS) begin
        bits_at[prefix] = MAX_BITS;
      end else begin
        bits_at[prefix] = len_at[prefix];
      end
    end
  end

  // late selection by the head prefix, sixteen zeros start an escape and are read alone
  always_comb begin
    code_bits = head_is[PREFIXES] ? 6'd16 : '0;
    pair_take = 1'b0;
    for (int prefix = 0; prefix < PREFIXES; prefix++) begin
      code_bits = code_bits | (head_is[prefix] ? bits_at[prefix] : '0);
      pair_take = pair_take | (head_is[prefix] && fits_at[prefix]);
    end
  end

  // first level value
  logic [4:0] prefix;
  logic [4:0] level_size;
  logic [5:0] level_len;
  logic [15:0] suffix;
  logic [15:0] after_prefix;
  logic [LEVEL_CODE_W-1:0] level_code;
  logic [LEVEL_CODE_W-1:0] level_magnitude;

  always_comb begin
    prefix = escape ? 5'd16 + value_zeros : value_zeros;
    level_size = size_at[value_zeros[3:0]];
    level_len = len_at[value_zeros[3:0]];
    after_prefix = 16'(window << (value_zeros + 1'b1) >> 48);
    suffix = after_prefix >> (5'd16 - level_size);

    level_code = LEVEL_CODE_W'(((prefix >= 5'd15) ? 5'd15 : prefix)) << suffix_len;
    level_code = level_code + LEVEL_CODE_W'(suffix);
    if (prefix >= 5'd15 && suffix_len == '0) begin
      level_code = level_code + LEVEL_CODE_W'(15);
    end
    if (prefix >= 5'd16) begin
      level_code = level_code + (LEVEL_CODE_W'(1) << (prefix - 5'd3)) - LEVEL_CODE_W'(4096);
    end
    if (first_level) begin
      level_code = level_code + LEVEL_CODE_W'(2);
    end

    // even codes are positive, odd codes negative
    level_magnitude = (level_code + LEVEL_CODE_W'(2) - LEVEL_CODE_W'(level_code[0])) >> 1;
    level_value = level_code[0] ? COEF_W'(-level_magnitude) : COEF_W'(level_magnitude);
  end

  // only an escape code can leave the 16-bit range, its code is in range up to 65535 except
  // 65534, so the suffix is compared with a limit set by the prefix and the state
  localparam int unsigned ESCAPE_PREFIXES = 4;
  logic [ESCAPE_PREFIXES-1:0] escape_in_range_at;

  always_comb begin
    for (int extra = 0; extra < ESCAPE_PREFIXES; extra++) begin
      logic [15:0] escape_suffix;
      logic [16:0] limit;
      escape_suffix = window[62-extra-:16] >> (3 - extra);
      limit = 17'(65535 + 4096 - (1 << (13 + extra))) - (17'(15) << suffix_len)
          - ((suffix_len == '0) ? 17'd15 : 17'd0) - (first_level ? 17'd2 : 17'd0);
      escape_in_range_at[extra] = ({1'b0, escape_suffix} <= limit)
          && ({1'b0, escape_suffix} != limit - 1'b1);
    end
    level_in_range = !escape || (value_zeros >= 5'(ESCAPE_PREFIXES))
        || escape_in_range_at[value_zeros[1:0]];
  end

  // second level value
  logic [ 4:0] pair_zeros;
  logic [31:0] pair_head;
  logic [15:0] pair_after;
  logic [ 2:0] pair_suffix_len;
  logic [ 9:0] pair_code;

  always_comb begin
    pair_zeros = second_zeros_at[value_zeros[3:0]];
    pair_suffix_len = pair_short_len + 3'(long_at[value_zeros[3:0]]);
    pair_head = 32'(window << level_len >> 32);
    pair_after = 16'(pair_head << (pair_zeros + 1'b1) >> 16);
    pair_code = (10'(pair_zeros) << pair_suffix_len)
        | 10'(pair_after >> (5'd16 - {2'b00, pair_suffix_len}));

    // even codes are positive, odd codes negative
    pair_value = COEF_W'(pair_code[9:1]) + COEF_W'(1);
    if (pair_code[0]) begin
      pair_value = -pair_value;
    end
    pair_next_suffix_len = pair_suffix_len;
    if (pair_zeros >= 5'd3 && pair_suffix_len < 3'd6) begin
      pair_next_suffix_len = pair_suffix_len + 1'b1;
    end
  end

  // the suffix length a level leaves depends on its prefix alone, an escape always raises it
  always_comb begin
    if (escape) begin
      next_suffix_len = (pair_short_len < 3'd6) ? pair_short_len + 1'b1 : pair_short_len;
    end else begin
      next_suffix_len = pair_suffix_len;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_len;
  assign unused_len = level_len[5];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
