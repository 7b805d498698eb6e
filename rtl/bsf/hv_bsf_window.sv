module hv_bsf_window
  import hv_pkg::*;
#(
    localparam int unsigned WORD_W = 32,
    localparam int unsigned LANES = WORD_W / 8,
    localparam int unsigned BYTES_W = 2 * WORD_W,
    localparam int unsigned PACK_BYTES = BYTES_W / 8,
    localparam int unsigned COUNT_W = 32,
    localparam int unsigned LEFT_W = COUNT_W + 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic launch,
    input logic launch_jpeg,
    input logic [2:0] launch_bit_offset,
    input logic signed [LEFT_W-1:0] launch_raw_bits,

    input  logic              word_valid,
    output logic              word_ready,
    input  logic [WORD_W-1:0] word_bytes,
    input  logic [       2:0] word_count,
    input  logic [ LANES-1:0] word_open,
    input  logic              word_pad,

    input logic               end_known,
    input logic [COUNT_W-1:0] end_dropped_bits,
    input logic               end_has_stop,
    input logic [COUNT_W-1:0] end_tail_bits,

    input  logic     drop,
    output logic     dropped,
    output bsf_win_t win,

    output logic                     marker_seen,
    output logic signed [LEFT_W-1:0] marker_left
);

  localparam int unsigned LZ_SPAN = 16;

  // packer, bytes MSB first until a whole word is there
  logic [BYTES_W-1:0] pack;
  logic [3:0] pack_count;
  logic [PACK_BYTES-1:0] pack_open;
  logic [PACK_BYTES-1:0] pack_pad;
  logic pack_emit;
  logic [3:0] pack_after_emit;
  logic [BYTES_W-1:0] pack_shifted;
  logic [PACK_BYTES-1:0] open_shifted;
  logic [PACK_BYTES-1:0] pad_shifted;
  logic jpeg;
  logic hold;

  logic [WIN_W-1:0] bits;
  logic [2:0] words;
  logic restart;
  logic [2:0] restart_offset;

  // a drop is ignored right after a restart, when the consumer still holds its old offset
  logic dropping;
  logic take;

  // a jpeg word that ends in 0xff waits for the next byte, which tells whether a marker starts there
  assign hold = jpeg && (pack_count == 4'd4) && (pack[BYTES_W-1-8*(LANES-1)-:8] == 8'hff);

  assign dropping = drop && !restart;
  assign dropped = dropping;
  assign take = (pack_count >= 4'd4) && (words < 3'(WIN_WORDS)) && !hold;
  assign pack_emit = take;
  assign pack_after_emit = pack_emit ? pack_count - 4'd4 : pack_count;
  assign pack_shifted = pack_emit ? {pack[BYTES_W-WORD_W-1:0], WORD_W'(0)} : pack;
  assign open_shifted = pack_emit ? {pack_open[PACK_BYTES-LANES-1:0], LANES'(0)} : pack_open;
  assign pad_shifted = pack_emit ? {pack_pad[PACK_BYTES-LANES-1:0], LANES'(0)} : pack_pad;
  assign word_ready = (pack_after_emit < 4'd4) || (hold && (words < 3'(WIN_WORDS)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_count <= '0;
      jpeg <= 1'b0;
    end else if (launch || flush) begin
      pack_count <= '0;
      if (launch) jpeg <= launch_jpeg;
    end else begin
      pack_count <= pack_after_emit + ((word_valid && word_ready) ? 4'(word_count) : 4'd0);
    end
  end

  always_ff @(posedge clk) begin
    if (launch || flush) begin
      pack <= '0;
      pack_open <= '0;
      pack_pad <= '0;
    end else if (word_valid && word_ready) begin
      pack <= pack_shifted | ({word_bytes, (BYTES_W - WORD_W)'(0)} >> {pack_after_emit, 3'b000});
      pack_open <= open_shifted | ({word_open, (PACK_BYTES - LANES)'(0)} >> pack_after_emit);
      pack_pad <= pad_shifted | ({{LANES{word_pad}}, (PACK_BYTES - LANES)'(0)} >> pack_after_emit);
    end else begin
      pack <= pack_shifted;
      pack_open <= open_shifted;
      pack_pad <= pad_shifted;
    end
  end

  // first marker of the words taken, a 0xff whose next byte follows it directly
  logic [LANES-1:0] lane_marker;
  logic [1:0] marker_lane;
  logic marker_found;
  logic end_checked;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_marker[lane] = (pack[BYTES_W-1-8*lane-:8] == 8'hff) && pack_open[PACK_BYTES-2-lane];
    end
    marker_lane = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (lane_marker[lane]) marker_lane = 2'(lane);
    end
  end

  assign marker_found = jpeg && take && !marker_seen && (lane_marker != '0);

  // once the first padding byte is taken, every byte of the data has been looked at
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_seen <= 1'b0;
      end_checked <= 1'b0;
    end else if (launch || flush) begin
      marker_seen <= 1'b0;
      end_checked <= 1'b0;
    end else begin
      if (marker_found) marker_seen <= 1'b1;
      if (take && (pack_pad[PACK_BYTES-1-:LANES] != '0)) end_checked <= 1'b1;
    end
  end

  // window of whole words, the consumer's drop only selects between two prepared values
  logic [ WIN_W-1:0] kept;
  logic [ WIN_W-1:0] shifted;
  logic [ WIN_W-1:0] bits_next;
  logic [ WIN_W-1:0] word_at_kept;
  logic [ WIN_W-1:0] word_at_shifted;
  logic [WORD_W-1:0] pack_word;

  assign pack_word = pack[BYTES_W-1-:WORD_W];
  assign word_at_kept = take ? ({pack_word, (WIN_W - WORD_W)'(0)} >> {words, 5'b00000}) : '0;
  assign word_at_shifted = take
      ? ({pack_word, (WIN_W - WORD_W)'(0)} >> {words - 3'd1, 5'b00000}) : '0;
  assign kept = bits | word_at_kept;
  assign shifted = {bits[WIN_W-WORD_W-1:0], WORD_W'(0)} | word_at_shifted;
  assign bits_next = dropping ? shifted : kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words <= '0;
      restart <= 1'b0;
      restart_offset <= '0;
    end else if (launch || flush) begin
      words <= '0;
      restart <= 1'b1;
      restart_offset <= launch ? launch_bit_offset : '0;
    end else begin
      words   <= words + 3'(take) - 3'(dropping);
      restart <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bits <= '0;
    end else if (launch || flush) begin
      bits <= '0;
    end else begin
      bits <= bits_next;
    end
  end

  // leading zeros at every position a view can reach, from the next window
  function automatic logic [4:0] zeros16(input logic [LZ_SPAN-1:0] span);
    logic [4:0] count;
    count = 5'(LZ_SPAN);
    for (int b = 0; b < LZ_SPAN; b++) begin
      if (span[b]) begin
        count = 5'(LZ_SPAN - 1 - b);
      end
    end
    return count;
  endfunction

  logic [WIN_ZERO_POSITIONS-1:0][4:0] zeros;
  logic [WIN_W+LZ_SPAN-1:0] bits_padded;

  assign bits_padded = {bits_next, LZ_SPAN'(0)};

  always_ff @(posedge clk) begin
    for (int position = 0; position < WIN_ZERO_POSITIONS; position++) begin
      if (launch || flush) begin
        zeros[position] <= 5'(LZ_SPAN);
      end else begin
        zeros[position] <= zeros16(bits_padded[WIN_W+LZ_SPAN-1-position-:LZ_SPAN]);
      end
    end
  end

  // bits left from window position 0, the end adjustment applies once.
  // In jpeg the first marker ends the data in place of the end address.
  logic signed [LEFT_W-1:0] left;
  logic end_applied;
  logic signed [LEFT_W-1:0] end_adjust;
  logic signed [LEFT_W-1:0] left_kept;
  logic signed [LEFT_W-1:0] left_shifted;
  logic signed [LEFT_W-1:0] left_next;
  logic signed [LEFT_W-1:0] tail_kept;
  logic signed [LEFT_W-1:0] tail_shifted;
  logic signed [LEFT_W-1:0] tail_next;
  logic signed [LEFT_W-1:0] marker_pos;

  assign marker_pos = LEFT_W'({words, 5'b00000}) + LEFT_W'({marker_lane, 3'b000});
  assign end_adjust = (end_known && !end_applied && !marker_seen) ? LEFT_W'(end_dropped_bits) : '0;
  assign left_kept = marker_found ? marker_pos : left - end_adjust;
  assign left_shifted = left_kept - LEFT_W'(WORD_W);
  assign left_next = dropping ? left_shifted : left_kept;
  assign tail_kept = left_kept - LEFT_W'(end_tail_bits);
  assign tail_shifted = left_shifted - LEFT_W'(end_tail_bits);
  assign tail_next = dropping ? tail_shifted : tail_kept;
  assign marker_left = left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left <= '0;
      end_applied <= 1'b0;
    end else if (launch || flush) begin
      left <= launch ? launch_raw_bits + LEFT_W'(launch_bit_offset) : '0;
      end_applied <= 1'b0;
    end else begin
      left <= left_next;
      if (end_known) begin
        end_applied <= 1'b1;
      end
    end
  end

  // view bookkeeping, registered with the window
  logic [WIN_LEFT_W-1:0] left_sat;
  logic left_low;
  logic past_end;
  logic tail_near;
  logic [WIN_OFFSET_W-1:0] tail_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_sat  <= '0;
      left_low  <= 1'b1;
      past_end  <= 1'b0;
      tail_near <= 1'b0;
      tail_pos  <= '0;
    end else if (launch || flush) begin
      left_sat  <= '0;
      left_low  <= 1'b1;
      past_end  <= 1'b0;
      tail_near <= 1'b0;
      tail_pos  <= '0;
    end else begin
      past_end <= left_next[LEFT_W-1];
      if (left_next[LEFT_W-1]) begin
        left_sat <= '0;
      end else if (left_next[LEFT_W-2:WIN_LEFT_W] != '0) begin
        left_sat <= '1;
      end else begin
        left_sat <= left_next[WIN_LEFT_W-1:0];
      end
      left_low <= left_next[LEFT_W-1] || (left_next[LEFT_W-2:WIN_OFFSET_W] == '0);
      tail_near <= end_known && end_has_stop && !marker_seen && !marker_found
          && !tail_next[LEFT_W-1] && (tail_next[LEFT_W-2:WIN_OFFSET_W] == '0);
      tail_pos <= tail_next[WIN_OFFSET_W-1:0];
    end
  end

  always_comb begin
    win.bits = bits;
    win.zeros = zeros;
    win.words = words;
    win.restart = restart;
    win.restart_offset = restart_offset;
    win.left = left_sat;
    win.left_low = left_low;
    win.left_exact = jpeg ? marker_seen || (end_applied && end_checked) : end_applied;
    win.past_end = past_end;
    win.tail_near = tail_near;
    win.tail_pos = tail_pos;
  end

endmodule
