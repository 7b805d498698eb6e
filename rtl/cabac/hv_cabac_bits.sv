module hv_cabac_bits
  import hv_pkg::*;
  import hv_cabac_pkg::*;
#(
    localparam int unsigned BUF_W   = 64,
    localparam int unsigned WORD_W  = 32,
    localparam int unsigned COUNT_W = $clog2(BUF_W + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic            view_valid,
    input  bsf_view_t       view,
    output logic            consume_valid,
    output logic      [5:0] consume_bits,

    output logic              ready,
    output logic [HEAD_W-1:0] head,
    output logic [       2:0] bit_pos,
    input  logic              used_valid,
    input  logic [USED_W-1:0] used_bits,
    output logic              overrun,

    input  logic drain_start,
    output logic drain_busy,
    output logic drain_clean
);

  logic [BUF_W-1:0] buffer;
  logic [COUNT_W-1:0] count;
  logic pos_known;

  // refill in whole words while there is room, stopping exactly at the end of the data
  logic exhausted;
  logic take;
  logic [5:0] take_bits;
  logic [COUNT_W-1:0] joined_count;
  logic [BUF_W-1:0] joined;

  assign exhausted = view_valid && view.bits_left_exact && (view.bits_left == '0);
  assign take = view_valid && !exhausted && (count <= COUNT_W'(BUF_W - WORD_W));
  assign take_bits = (view.bits_left_exact && view.bits_left < 16'(WORD_W)) ? view.bits_left[5:0]
      : 6'(WORD_W);
  assign joined = buffer | (take ? ({view.window[63-:WORD_W], (BUF_W - WORD_W)'(0)} >> count) : '0);
  assign joined_count = count + (take ? COUNT_W'(take_bits) : '0);

  assign consume_valid = take;
  assign consume_bits = take_bits;

  // past the end of the data the buffer reads as zeros, known a cycle late to keep hv_bsf's view
  // out of the bin loop
  logic ended;
  assign ready = !drain_busy && (count >= COUNT_W'(9) || ended);
  assign head  = buffer[BUF_W-1-:HEAD_W];

  // the rest of the byte holding the stop bit is not checked, libx264 sets its last bit
  logic [COUNT_W-1:0] shift;
  logic [2:0] byte_rest;
  logic last_bit;
  assign byte_rest = 3'd0 - bit_pos;
  always_comb begin
    if (drain_busy) begin
      shift = count;
    end else if (drain_start) begin
      shift = COUNT_W'(byte_rest);
    end else begin
      shift = used_valid ? COUNT_W'(used_bits) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer <= '0;
      count <= '0;
      pos_known <= 1'b0;
      bit_pos <= '0;
      overrun <= 1'b0;
      drain_busy <= 1'b0;
      drain_clean <= 1'b0;
      last_bit <= 1'b0;
      ended <= 1'b0;
    end else if (clear) begin
      buffer <= '0;
      count <= '0;
      pos_known <= 1'b0;
      bit_pos <= '0;
      overrun <= 1'b0;
      drain_busy <= 1'b0;
      drain_clean <= 1'b0;
      last_bit <= 1'b0;
      ended <= 1'b0;
    end else begin
      ended  <= ended || exhausted;
      buffer <= joined << shift;
      count  <= (joined_count > shift) ? joined_count - shift : '0;
      if (!pos_known && take) begin
        pos_known <= 1'b1;
        bit_pos   <= view.bit_pos + 3'(shift);
      end else begin
        bit_pos <= bit_pos + 3'(shift);
      end
      if (used_valid && !drain_busy && COUNT_W'(used_bits) > joined_count) begin
        overrun <= 1'b1;
      end
      if (used_valid && used_bits != '0) begin
        last_bit <= head[HEAD_W-32'(used_bits)];
      end

      // everything after the last bit of the slice data must be zero
      if (drain_start) begin
        drain_busy  <= 1'b1;
        drain_clean <= last_bit;
      end else if (drain_busy) begin
        if (joined != '0) begin
          drain_clean <= 1'b0;
        end
        if (exhausted || (view_valid && view.overrun)) begin
          drain_busy <= 1'b0;
        end
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_view;
  assign unused_view = ^{view.window[WORD_W-1:0], view.bits_left[15:6], view.trailing, view.ue_len,
      view.ue_valid, view.ue_value, view.se_value, view.zeros};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
