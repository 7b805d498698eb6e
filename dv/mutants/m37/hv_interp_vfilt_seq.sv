module hv_interp_vfilt_seq (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic hfilt_valid_s2,
    input logic [92:0] hfilt_tag_s2,
    input logic [143:0] hfilt_full_s2,
    input logic [239:0] hfilt_half_s2
);

  logic trigger;

  logic gold_vfilt_valid_s5;
  logic gate_vfilt_valid_s5;
  logic [92:0] gold_vfilt_tag_s5;
  logic [92:0] gate_vfilt_tag_s5;
  logic gold_vfilt_valid_s6;
  logic gate_vfilt_valid_s6;
  logic [92:0] gold_vfilt_tag_s6;
  logic [92:0] gate_vfilt_tag_s6;
  logic [127:0] gold_vfilt_pred_s6;
  logic [127:0] gate_vfilt_pred_s6;
  logic gold_vfilt_busy;
  logic gate_vfilt_busy;

  // registers without a reset
  logic [719:0] gold_win_full;
  logic [719:0] gate_win_full;
  logic [1199:0] gold_win_half;
  logic [1199:0] gate_win_half;
  logic [92:0] gold_tag_s3;
  logic [92:0] gate_tag_s3;
  logic [161:0] gold_outer_full_s3;
  logic [161:0] gate_outer_full_s3;
  logic [161:0] gold_mid_full_s3;
  logic [161:0] gate_mid_full_s3;
  logic [161:0] gold_inner_full_s3;
  logic [161:0] gate_inner_full_s3;
  logic [255:0] gold_outer_half_s3;
  logic [255:0] gate_outer_half_s3;
  logic [255:0] gold_mid_half_s3;
  logic [255:0] gate_mid_half_s3;
  logic [255:0] gold_inner_half_s3;
  logic [255:0] gate_inner_half_s3;
  logic [143:0] gold_full_s3;
  logic [143:0] gate_full_s3;
  logic [127:0] gold_full_below_s3;
  logic [127:0] gate_full_below_s3;
  logic [127:0] gold_half_b_s3;
  logic [127:0] gate_half_b_s3;
  logic [127:0] gold_half_s_s3;
  logic [127:0] gate_half_s_s3;
  logic [92:0] gold_tag_s4;
  logic [92:0] gate_tag_s4;
  logic [269:0] gold_half_v_s4;
  logic [269:0] gate_half_v_s4;
  logic [335:0] gold_half_j_s4;
  logic [335:0] gate_half_j_s4;
  logic [143:0] gold_full_s4;
  logic [143:0] gate_full_s4;
  logic [127:0] gold_full_below_s4;
  logic [127:0] gate_full_below_s4;
  logic [127:0] gold_half_b_s4;
  logic [127:0] gate_half_b_s4;
  logic [127:0] gold_half_s_s4;
  logic [127:0] gate_half_s_s4;
  logic [92:0] gold_tag_s5;
  logic [92:0] gate_tag_s5;
  logic [143:0] gold_half_v_s5;
  logic [143:0] gate_half_v_s5;
  logic [127:0] gold_half_j_s5;
  logic [127:0] gate_half_j_s5;
  logic [143:0] gold_full_s5;
  logic [143:0] gate_full_s5;
  logic [127:0] gold_full_below_s5;
  logic [127:0] gate_full_below_s5;
  logic [127:0] gold_half_b_s5;
  logic [127:0] gate_half_b_s5;
  logic [127:0] gold_half_s_s5;
  logic [127:0] gate_half_s_s5;
  logic [92:0] gold_tag_s6;
  logic [92:0] gate_tag_s6;
  logic [127:0] gold_pred_s6;
  logic [127:0] gate_pred_s6;

  miter miter (
      .in_clk(clk),
      .in_rst_n(rst_n),
      .in_clear(clear),
      .in_hfilt_valid_s2(hfilt_valid_s2),
      .in_hfilt_tag_s2(hfilt_tag_s2),
      .in_hfilt_full_s2(hfilt_full_s2),
      .in_hfilt_half_s2(hfilt_half_s2),
      .trigger(trigger),
      .gold_vfilt_valid_s5(gold_vfilt_valid_s5),
      .gate_vfilt_valid_s5(gate_vfilt_valid_s5),
      .gold_vfilt_tag_s5(gold_vfilt_tag_s5),
      .gate_vfilt_tag_s5(gate_vfilt_tag_s5),
      .gold_vfilt_valid_s6(gold_vfilt_valid_s6),
      .gate_vfilt_valid_s6(gate_vfilt_valid_s6),
      .gold_vfilt_tag_s6(gold_vfilt_tag_s6),
      .gate_vfilt_tag_s6(gate_vfilt_tag_s6),
      .gold_vfilt_pred_s6(gold_vfilt_pred_s6),
      .gate_vfilt_pred_s6(gate_vfilt_pred_s6),
      .gold_vfilt_busy(gold_vfilt_busy),
      .gate_vfilt_busy(gate_vfilt_busy),
      .gold_win_full(gold_win_full),
      .gate_win_full(gate_win_full),
      .gold_win_half(gold_win_half),
      .gate_win_half(gate_win_half),
      .gold_tag_s3(gold_tag_s3),
      .gate_tag_s3(gate_tag_s3),
      .gold_outer_full_s3(gold_outer_full_s3),
      .gate_outer_full_s3(gate_outer_full_s3),
      .gold_mid_full_s3(gold_mid_full_s3),
      .gate_mid_full_s3(gate_mid_full_s3),
      .gold_inner_full_s3(gold_inner_full_s3),
      .gate_inner_full_s3(gate_inner_full_s3),
      .gold_outer_half_s3(gold_outer_half_s3),
      .gate_outer_half_s3(gate_outer_half_s3),
      .gold_mid_half_s3(gold_mid_half_s3),
      .gate_mid_half_s3(gate_mid_half_s3),
      .gold_inner_half_s3(gold_inner_half_s3),
      .gate_inner_half_s3(gate_inner_half_s3),
      .gold_full_s3(gold_full_s3),
      .gate_full_s3(gate_full_s3),
      .gold_full_below_s3(gold_full_below_s3),
      .gate_full_below_s3(gate_full_below_s3),
      .gold_half_b_s3(gold_half_b_s3),
      .gate_half_b_s3(gate_half_b_s3),
      .gold_half_s_s3(gold_half_s_s3),
      .gate_half_s_s3(gate_half_s_s3),
      .gold_tag_s4(gold_tag_s4),
      .gate_tag_s4(gate_tag_s4),
      .gold_half_v_s4(gold_half_v_s4),
      .gate_half_v_s4(gate_half_v_s4),
      .gold_half_j_s4(gold_half_j_s4),
      .gate_half_j_s4(gate_half_j_s4),
      .gold_full_s4(gold_full_s4),
      .gate_full_s4(gate_full_s4),
      .gold_full_below_s4(gold_full_below_s4),
      .gate_full_below_s4(gate_full_below_s4),
      .gold_half_b_s4(gold_half_b_s4),
      .gate_half_b_s4(gate_half_b_s4),
      .gold_half_s_s4(gold_half_s_s4),
      .gate_half_s_s4(gate_half_s_s4),
      .gold_tag_s5(gold_tag_s5),
      .gate_tag_s5(gate_tag_s5),
      .gold_half_v_s5(gold_half_v_s5),
      .gate_half_v_s5(gate_half_v_s5),
      .gold_half_j_s5(gold_half_j_s5),
      .gate_half_j_s5(gate_half_j_s5),
      .gold_full_s5(gold_full_s5),
      .gate_full_s5(gate_full_s5),
      .gold_full_below_s5(gold_full_below_s5),
      .gate_full_below_s5(gate_full_below_s5),
      .gold_half_b_s5(gold_half_b_s5),
      .gate_half_b_s5(gate_half_b_s5),
      .gold_half_s_s5(gold_half_s_s5),
      .gate_half_s_s5(gate_half_s_s5),
      .gold_tag_s6(gold_tag_s6),
      .gate_tag_s6(gate_tag_s6),
      .gold_pred_s6(gold_pred_s6),
      .gate_pred_s6(gate_pred_s6)
  );

  // first cycle in reset, with equal values in the registers without one
  always_comb begin
    if ($initstate) begin
      assume (!rst_n);
      assume (gold_win_full == gate_win_full);
      assume (gold_win_half == gate_win_half);
      assume (gold_tag_s3 == gate_tag_s3);
      assume (gold_outer_full_s3 == gate_outer_full_s3);
      assume (gold_mid_full_s3 == gate_mid_full_s3);
      assume (gold_inner_full_s3 == gate_inner_full_s3);
      assume (gold_outer_half_s3 == gate_outer_half_s3);
      assume (gold_mid_half_s3 == gate_mid_half_s3);
      assume (gold_inner_half_s3 == gate_inner_half_s3);
      assume (gold_full_s3 == gate_full_s3);
      assume (gold_full_below_s3 == gate_full_below_s3);
      assume (gold_half_b_s3 == gate_half_b_s3);
      assume (gold_half_s_s3 == gate_half_s_s3);
      assume (gold_tag_s4 == gate_tag_s4);
      assume (gold_half_v_s4 == gate_half_v_s4);
      assume (gold_half_j_s4 == gate_half_j_s4);
      assume (gold_full_s4 == gate_full_s4);
      assume (gold_full_below_s4 == gate_full_below_s4);
      assume (gold_half_b_s4 == gate_half_b_s4);
      assume (gold_half_s_s4 == gate_half_s_s4);
      assume (gold_tag_s5 == gate_tag_s5);
      assume (gold_half_v_s5 == gate_half_v_s5);
      assume (gold_half_j_s5 == gate_half_j_s5);
      assume (gold_full_s5 == gate_full_s5);
      assume (gold_full_below_s5 == gate_full_below_s5);
      assume (gold_half_b_s5 == gate_half_b_s5);
      assume (gold_half_s_s5 == gate_half_s_s5);
      assume (gold_tag_s6 == gate_tag_s6);
      assume (gold_pred_s6 == gate_pred_s6);
    end
  end

endmodule
