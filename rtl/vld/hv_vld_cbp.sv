module hv_vld_cbp
  import hv_pkg::*;
(
    input logic      mono,
    input logic      pair_allowed,
    input logic      inter,
    input bsf_view_t view,

    output logic       cbp_take,
    output logic [5:0] pair_len,
    output logic       cbp_behind_bad,
    output logic [5:0] cbp_code,
    output logic [5:0] cbp_code_behind
);

  // coded_block_pattern for intra macroblocks (ITU-T H.264, table 9-4)
  localparam logic [47:0][5:0] CBP_INTRA_420 = {
    6'd41,
    6'd38,
    6'd40,
    6'd36,
    6'd34,
    6'd33,
    6'd32,
    6'd25,
    6'd22,
    6'd9,
    6'd6,
    6'd24,
    6'd20,
    6'd18,
    6'd17,
    6'd8,
    6'd4,
    6'd2,
    6'd1,
    6'd44,
    6'd42,
    6'd37,
    6'd35,
    6'd28,
    6'd26,
    6'd21,
    6'd19,
    6'd12,
    6'd10,
    6'd5,
    6'd3,
    6'd16,
    6'd46,
    6'd45,
    6'd43,
    6'd39,
    6'd14,
    6'd13,
    6'd11,
    6'd7,
    6'd30,
    6'd29,
    6'd27,
    6'd23,
    6'd0,
    6'd15,
    6'd31,
    6'd47
  };
  localparam logic [15:0][3:0] CBP_INTRA_MONO = {
    4'd9,
    4'd6,
    4'd8,
    4'd4,
    4'd2,
    4'd1,
    4'd12,
    4'd10,
    4'd5,
    4'd3,
    4'd14,
    4'd13,
    4'd11,
    4'd7,
    4'd0,
    4'd15
  };

  // coded_block_pattern for inter macroblocks
  localparam logic [47:0][5:0] CBP_INTER_420 = {
    6'd41,
    6'd38,
    6'd25,
    6'd22,
    6'd30,
    6'd29,
    6'd27,
    6'd23,
    6'd28,
    6'd26,
    6'd21,
    6'd19,
    6'd24,
    6'd20,
    6'd18,
    6'd17,
    6'd46,
    6'd45,
    6'd43,
    6'd39,
    6'd40,
    6'd36,
    6'd34,
    6'd33,
    6'd44,
    6'd42,
    6'd37,
    6'd35,
    6'd31,
    6'd9,
    6'd6,
    6'd14,
    6'd13,
    6'd11,
    6'd7,
    6'd47,
    6'd15,
    6'd12,
    6'd10,
    6'd5,
    6'd3,
    6'd32,
    6'd8,
    6'd4,
    6'd2,
    6'd1,
    6'd16,
    6'd0
  };
  localparam logic [15:0][3:0] CBP_INTER_MONO = {
    4'd9,
    4'd6,
    4'd14,
    4'd13,
    4'd11,
    4'd7,
    4'd15,
    4'd12,
    4'd10,
    4'd5,
    4'd3,
    4'd8,
    4'd4,
    4'd2,
    4'd1,
    4'd0
  };

  // coded_block_pattern behind intra_chroma_pred_mode, whose valid codes are 1, 3 or 5 bits, read
  // in the same cycle when its own code is at most 11 bits; both lengths are added for each
  // chroma code length ahead of the selection
  logic [15:0] cbp_head;
  logic [4:0] cbp_zeros;
  logic [10:0] cbp_bits;
  logic [5:0] cbp_value;
  logic [2:0][5:0] pair_len_at;

  always_comb begin
    for (int prefix = 0; prefix < 3; prefix++) begin
      pair_len_at[prefix] = 6'(2 * prefix + 2) + {view.zeros[2*prefix+1], 1'b0};
    end
    unique case (view.zeros[0])
      5'd0: begin
        cbp_zeros = view.zeros[1];
        pair_len  = pair_len_at[0];
      end
      5'd1: begin
        cbp_zeros = view.zeros[3];
        pair_len  = pair_len_at[1];
      end
      default: begin
        cbp_zeros = view.zeros[5];
        pair_len  = pair_len_at[2];
      end
    endcase
    cbp_head  = 16'(view.window << view.ue_len >> 48);
    cbp_bits  = 11'(cbp_head >> (5'd15 - {cbp_zeros[3:0], 1'b0}));
    cbp_value = 6'(cbp_bits - 11'd1);
    cbp_take  = pair_allowed && (view.zeros[0] <= 5'd2) && (cbp_zeros <= 5'd5);
  end

  assign cbp_behind_bad = (cbp_value > 6'd47);
  always_comb begin
    if (inter) begin
      cbp_code = mono ? {2'b00, CBP_INTER_MONO[view.ue_value[3:0]]} : CBP_INTER_420[view.ue_value[5:0]];
    end else begin
      cbp_code = mono ? {2'b00, CBP_INTRA_MONO[view.ue_value[3:0]]} : CBP_INTRA_420[view.ue_value[5:0]];
    end
  end
  assign cbp_code_behind = CBP_INTRA_420[cbp_value];

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_view;
  assign unused_view = ^{view.window[15:0], view.zeros, view.bit_pos, view.bits_left,
                         view.bits_left_exact, view.trailing, view.overrun, view.ue_valid,
                         view.ue_value[31:6], view.se_value};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
