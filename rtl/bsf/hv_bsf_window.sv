module hv_bsf_window
  import hv_pkg::*;
#(
    localparam int unsigned WIN_W   = 96,
    localparam int unsigned VIEW_W  = 64,
    localparam int unsigned WORD_W  = 32,
    localparam int unsigned CNT_W   = $clog2(WIN_W + 1),
    localparam int unsigned COUNT_W = 32,
    localparam int unsigned LEFT_W  = COUNT_W + 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic launch,
    input logic [2:0] launch_bit_offset,
    input logic signed [LEFT_W-1:0] launch_raw_bits,

    input  logic              word_valid,
    output logic              word_ready,
    input  logic [WORD_W-1:0] word_bytes,
    input  logic [       2:0] word_count,

    input logic               end_known,
    input logic [COUNT_W-1:0] end_dropped_bits,
    input logic               end_has_stop,
    input logic [COUNT_W-1:0] end_tail_bits,

    input  logic            consume_valid,
    input  logic      [5:0] consume_bits,
    output logic            view_valid,
    output bsf_view_t       view
);

  localparam int unsigned LZ_SPAN = 16;
  localparam int unsigned MAX_CONSUME = 32;
  localparam int unsigned REACH = MAX_CONSUME + VIEW_ZERO_OFFSETS;
  localparam int unsigned LOW_W = 6;

  logic [WIN_W-1:0] window;
  logic [CNT_W-1:0] fill;
  logic [VIEW_ZERO_OFFSETS-1:0][4:0] zeros;
  // the Exp-Golomb fields have their own copy of the head zero count, which keeps their loads
  // off the count that consumers compare late in the consume loop
  (* keep *) logic [4:0] ue_zeros;
  logic [2:0] skip_bits;
  logic [2:0] bit_pos;
  logic signed [LEFT_W-1:0] bits_left;
  logic end_applied;
  logic trailing;
  logic overrun;

  // concatenation of the window and the incoming word behind its valid bits
  logic take;
  logic [WIN_W-1:0] joined;
  logic [CNT_W-1:0] joined_fill;

  assign take = word_valid && (fill <= CNT_W'(WIN_W - WORD_W));
  assign word_ready = take;
  assign joined = window | (take ? ({word_bytes, (WIN_W - WORD_W)'(0)} >> fill) : '0);
  assign joined_fill = fill + (take ? CNT_W'({word_count, 3'b000}) : '0);

  // leading zeros at every position a consume and a view offset can reach together
  function automatic logic [4:0] zeros16(input logic [LZ_SPAN-1:0] bits);
    logic [4:0] count;
    count = 5'(LZ_SPAN);
    for (int b = 0; b < LZ_SPAN; b++) begin
      if (bits[b]) begin
        count = 5'(LZ_SPAN - 1 - b);
      end
    end
    return count;
  endfunction

  logic [REACH-1:0][4:0] joined_zeros;
  always_comb begin
    for (int position = 0; position < REACH; position++) begin
      joined_zeros[position] = zeros16(joined[WIN_W-1-position-:LZ_SPAN]);
    end
  end

  // view ready for every consume size
  logic [MAX_CONSUME:0] full_after;
  always_comb begin
    for (int size = 0; size <= MAX_CONSUME; size++) begin
      full_after[size] = joined_fill >= CNT_W'(MAX_CONSUME + size);
    end
  end

  // end of data against the low bits of the consume only, the upper bits are settled early
  logic skipping;
  logic [5:0] shift_bits;
  logic [5:0] counted_bits;
  logic signed [LEFT_W-1:0] end_adjust;
  logic signed [LEFT_W-1:0] left_before;
  logic signed [LEFT_W-1:0] trail_distance;
  logic [LOW_W:0] left_low;
  logic [LEFT_W-LOW_W-1:0] left_high_less;
  logic left_below_64;
  logic trail_near;

  assign skipping = (skip_bits != '0) && (fill >= CNT_W'(8));
  assign end_adjust = (end_known && !end_applied) ? LEFT_W'(end_dropped_bits) : '0;
  assign left_before = bits_left - end_adjust;
  assign trail_distance = left_before - LEFT_W'(end_tail_bits);
  assign left_high_less = left_before[LEFT_W-1:LOW_W] - 1'b1;
  assign left_below_64 = (left_before[LEFT_W-1:LOW_W] == '0);
  assign trail_near = end_known && end_has_stop && (trail_distance[LEFT_W-1:LOW_W] == '0);

  // late part, the consume count only selects and shifts from here on
  logic [REACH-1:0][4:0] zeros_shifted;

  assign shift_bits = skipping ? {3'b000, skip_bits} : (consume_valid ? consume_bits : '0);
  assign counted_bits = (consume_valid && !skipping) ? consume_bits : '0;
  assign left_low = {1'b0, left_before[LOW_W-1:0]} - {1'b0, counted_bits};

  always_comb begin
    zeros_shifted = joined_zeros;
    for (int stage = 0; stage < 6; stage++) begin
      if (shift_bits[stage]) begin
        for (int position = 0; position < REACH; position++) begin
          zeros_shifted[position] = (position + (1 << stage) < REACH)
              ? zeros_shifted[position+(1<<stage)] : 5'(LZ_SPAN);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window <= '0;
      fill <= '0;
      zeros <= '0;
      ue_zeros <= '0;
      skip_bits <= '0;
      bit_pos <= '0;
      view_valid <= 1'b0;
      bits_left <= '0;
      end_applied <= 1'b0;
      trailing <= 1'b0;
      overrun <= 1'b0;
    end else if (launch || flush) begin
      window <= '0;
      fill <= '0;
      zeros <= '0;
      ue_zeros <= '0;
      skip_bits <= launch ? launch_bit_offset : '0;
      bit_pos <= '0;
      view_valid <= 1'b0;
      bits_left <= launch ? launch_raw_bits : '0;
      end_applied <= 1'b0;
      trailing <= 1'b0;
      overrun <= 1'b0;
    end else begin
      window <= joined << shift_bits;
      fill <= joined_fill - CNT_W'(shift_bits);
      zeros <= zeros_shifted[VIEW_ZERO_OFFSETS-1:0];
      ue_zeros <= zeros_shifted[0];
      if (skipping) begin
        skip_bits <= '0;
      end
      bit_pos <= bit_pos + shift_bits[2:0];
      view_valid <= full_after[shift_bits] && !skipping && (skip_bits == '0);
      bits_left <= {
        left_low[LOW_W] ? left_high_less : left_before[LEFT_W-1:LOW_W], left_low[LOW_W-1:0]
      };
      if (end_known) begin
        end_applied <= 1'b1;
      end
      trailing <= trail_near && (trail_distance[LOW_W-1:0] == counted_bits);
      overrun  <= overrun || left_before[LEFT_W-1] || (left_below_64 && left_low[LOW_W]);
    end
  end

  // view, Exp-Golomb fields decoded from the registered head
  logic [4:0] head_zeros;
  logic [WORD_W-1:0] head_word;
  logic [WORD_W-1:0] code_value;
  logic [15:0] code_half;

  assign head_zeros = ue_zeros;
  assign head_word  = window[WIN_W-1-:WORD_W];
  assign code_value = head_word >> (5'd31 - {head_zeros[3:0], 1'b0});
  assign code_half  = code_value[16:1];

  always_comb begin
    view.window = window[WIN_W-1-:VIEW_W];
    view.zeros = zeros;
    view.bit_pos = bit_pos;
    view.bits_left = (bits_left < 0) ? '0
                   : (bits_left > LEFT_W'(16'hffff)) ? 16'hffff : bits_left[15:0];
    view.bits_left_exact = end_applied;
    view.trailing = trailing;
    view.overrun = overrun;
    view.ue_valid = !head_zeros[4];
    view.ue_len = {head_zeros, 1'b1};
    view.ue_value = code_value - 1'b1;
    view.se_value = code_value[0] ? -32'(signed'({1'b0, code_half})) : 32'(code_half);
  end

endmodule
