module hv_bsf_unstuff_seq (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic launch,
    input logic [1:0] launch_mode,
    input logic launch_empty,
    input logic [35:0] launch_first_beat,
    input logic [35:0] launch_start_beat,
    input logic [3:0] launch_start_offset,
    input logic [35:0] launch_last_beat,
    input logic [3:0] launch_last_offset,
    input logic beat_valid,
    input logic [127:0] beat_data,
    input logic out_ready
);

  logic trigger;

  logic gold_beat_ready;
  logic gate_beat_ready;
  logic gold_out_valid;
  logic gate_out_valid;
  logic [31:0] gold_out_bytes;
  logic [31:0] gate_out_bytes;
  logic [2:0] gold_out_count;
  logic [2:0] gate_out_count;
  logic [3:0] gold_out_after_drop;
  logic [3:0] gate_out_after_drop;
  logic gold_out_pad;
  logic gate_out_pad;
  logic gold_end_known;
  logic gate_end_known;
  logic [31:0] gold_end_dropped_bits;
  logic [31:0] gate_end_dropped_bits;
  logic gold_end_has_stop;
  logic gate_end_has_stop;
  logic [31:0] gold_end_tail_bits;
  logic [31:0] gate_end_tail_bits;

  // registers without a reset
  logic [1:0] gold_mode;
  logic [1:0] gate_mode;
  logic [35:0] gold_start_beat;
  logic [35:0] gate_start_beat;
  logic [3:0] gold_start_offset;
  logic [3:0] gate_start_offset;
  logic [35:0] gold_last_beat;
  logic [35:0] gate_last_beat;
  logic [3:0] gold_last_offset;
  logic [3:0] gate_last_offset;
  logic [127:0] gold_beat_bytes;
  logic [127:0] gate_beat_bytes;
  logic gold_beat_before_start;
  logic gate_beat_before_start;
  logic gold_beat_is_start;
  logic gate_beat_is_start;
  logic gold_beat_is_last;
  logic gate_beat_is_last;

  miter miter (
      .in_clk(clk),
      .in_rst_n(rst_n),
      .in_flush(flush),
      .in_launch(launch),
      .in_launch_mode(launch_mode),
      .in_launch_empty(launch_empty),
      .in_launch_first_beat(launch_first_beat),
      .in_launch_start_beat(launch_start_beat),
      .in_launch_start_offset(launch_start_offset),
      .in_launch_last_beat(launch_last_beat),
      .in_launch_last_offset(launch_last_offset),
      .in_beat_valid(beat_valid),
      .in_beat_data(beat_data),
      .in_out_ready(out_ready),
      .trigger(trigger),
      .gold_beat_ready(gold_beat_ready),
      .gate_beat_ready(gate_beat_ready),
      .gold_out_valid(gold_out_valid),
      .gate_out_valid(gate_out_valid),
      .gold_out_bytes(gold_out_bytes),
      .gate_out_bytes(gate_out_bytes),
      .gold_out_count(gold_out_count),
      .gate_out_count(gate_out_count),
      .gold_out_after_drop(gold_out_after_drop),
      .gate_out_after_drop(gate_out_after_drop),
      .gold_out_pad(gold_out_pad),
      .gate_out_pad(gate_out_pad),
      .gold_end_known(gold_end_known),
      .gate_end_known(gate_end_known),
      .gold_end_dropped_bits(gold_end_dropped_bits),
      .gate_end_dropped_bits(gate_end_dropped_bits),
      .gold_end_has_stop(gold_end_has_stop),
      .gate_end_has_stop(gate_end_has_stop),
      .gold_end_tail_bits(gold_end_tail_bits),
      .gate_end_tail_bits(gate_end_tail_bits),
      .gold_mode(gold_mode),
      .gate_mode(gate_mode),
      .gold_start_beat(gold_start_beat),
      .gate_start_beat(gate_start_beat),
      .gold_start_offset(gold_start_offset),
      .gate_start_offset(gate_start_offset),
      .gold_last_beat(gold_last_beat),
      .gate_last_beat(gate_last_beat),
      .gold_last_offset(gold_last_offset),
      .gate_last_offset(gate_last_offset),
      .gold_beat_bytes(gold_beat_bytes),
      .gate_beat_bytes(gate_beat_bytes),
      .gold_beat_before_start(gold_beat_before_start),
      .gate_beat_before_start(gate_beat_before_start),
      .gold_beat_is_start(gold_beat_is_start),
      .gate_beat_is_start(gate_beat_is_start),
      .gold_beat_is_last(gold_beat_is_last),
      .gate_beat_is_last(gate_beat_is_last)
  );

  // first cycle in reset, with equal values in the registers without one
  always_comb begin
    if ($initstate) begin
      assume (!rst_n);
      assume (gold_mode == gate_mode);
      assume (gold_start_beat == gate_start_beat);
      assume (gold_start_offset == gate_start_offset);
      assume (gold_last_beat == gate_last_beat);
      assume (gold_last_offset == gate_last_offset);
      assume (gold_beat_bytes == gate_beat_bytes);
      assume (gold_beat_before_start == gate_beat_before_start);
      assume (gold_beat_is_start == gate_beat_is_start);
      assume (gold_beat_is_last == gate_beat_is_last);
      assume (gold_out_bytes == gate_out_bytes);
      assume (gold_out_count == gate_out_count);
      assume (gold_out_after_drop == gate_out_after_drop);
      assume (gold_out_pad == gate_out_pad);
      assume (gold_end_dropped_bits == gate_end_dropped_bits);
      assume (gold_end_has_stop == gate_end_has_stop);
      assume (gold_end_tail_bits == gate_end_tail_bits);
    end
  end

endmodule
