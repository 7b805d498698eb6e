module hv_dbf_bs
  import hv_pkg::*;
#(
    parameter int unsigned TAG_W = 3,
    parameter int unsigned PAIRS = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic                         in_valid,
    input  logic        [TAG_W-1:0]      in_tag,
    input  logic                         in_enable,
    input  logic                         in_mb_edge,
    input  logic                         in_vertical,
    input  logic        [PAIRS-1:0]      in_p_field,
    input  logic                         in_q_field,
    input  logic        [PAIRS-1:0]      in_p_intra,
    input  logic                         in_q_intra,
    input  logic        [PAIRS-1:0]      in_p_nz,
    input  logic        [PAIRS-1:0]      in_q_nz,
    input  logic        [PAIRS-1:0][1:0] in_p_mv_valid,
    input  logic        [PAIRS-1:0][1:0] in_q_mv_valid,
    input  blk_motion_t [PAIRS-1:0][1:0] in_p_motion,
    input  blk_motion_t [PAIRS-1:0][1:0] in_q_motion,
    output logic                         out_valid,
    output logic        [TAG_W-1:0]      out_tag,
    output logic        [PAIRS-1:0][2:0] out_bs
);

  localparam logic [14:0] MV_LIMIT = 15'd4;
  localparam logic [14:0] MV_LIMIT_FIELD = 15'd2;

  // list pairings for the motion comparisons, p list then q list
  localparam int unsigned L00 = 0;
  localparam int unsigned L11 = 1;
  localparam int unsigned L01 = 2;
  localparam int unsigned L10 = 3;

  typedef struct packed {
    logic       enable;
    logic       intra;
    logic       edge_strong;
    logic       coded;
    logic       mixed;
    logic       count_differs;
    logic       single;
    logic       dual;
    logic       single_ref_differs;
    logic       single_far;
    logic       dual_refs_equal_p;
    logic [3:0] ref_equal;
    logic [3:0] apart;
  } pair_s1_t;

  function automatic logic [14:0] abs_diff_mv(input logic signed [13:0] a,
                                              input logic signed [13:0] b);
    logic signed [14:0] diff;
    diff = 15'(a) - 15'(b);
    return diff[14] ? 15'(-diff) : 15'(diff);
  endfunction

  // the reference is compared separately, only the vectors are read here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic far_apart(input blk_motion_t a, input blk_motion_t b, input logic field);
    return (abs_diff_mv(a.mv_x, b.mv_x) >= MV_LIMIT) ||
        (abs_diff_mv(a.mv_y, b.mv_y) >= (field ? MV_LIMIT_FIELD : MV_LIMIT));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  pair_s1_t [PAIRS-1:0] pair_s1;
  pair_s1_t [PAIRS-1:0] pair_s1_next;
  logic                 valid_s1;
  logic     [TAG_W-1:0] tag_s1;

  // comparisons
  always_comb begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      blk_motion_t p0;
      blk_motion_t p1;
      blk_motion_t q0;
      blk_motion_t q1;
      logic [1:0] p_valid;
      logic [1:0] q_valid;
      logic p_list;
      logic q_list;
      p0 = in_p_motion[pair][0];
      p1 = in_p_motion[pair][1];
      q0 = in_q_motion[pair][0];
      q1 = in_q_motion[pair][1];
      p_valid = in_p_mv_valid[pair];
      q_valid = in_q_mv_valid[pair];
      p_list = !p_valid[0];
      q_list = !q_valid[0];
      pair_s1_next[pair].enable = in_enable;
      pair_s1_next[pair].intra = in_p_intra[pair] || in_q_intra;
      pair_s1_next[pair].edge_strong = in_mb_edge && (in_vertical || !(in_p_field[pair] || in_q_field));
      pair_s1_next[pair].coded = in_p_nz[pair] || in_q_nz[pair];
      pair_s1_next[pair].mixed = in_p_field[pair] != in_q_field;
      pair_s1_next[pair].count_differs = (2'(p_valid[0]) + 2'(p_valid[1])) != (2'(q_valid[0]) + 2'(q_valid[1]));
      pair_s1_next[pair].single = (p_valid[0] != p_valid[1]);
      pair_s1_next[pair].dual = (p_valid == 2'b11);
      pair_s1_next[pair].single_ref_differs = in_p_motion[pair][p_list].ref_pic != in_q_motion[pair][q_list].ref_pic;
      pair_s1_next[pair].single_far =
          far_apart(in_p_motion[pair][p_list], in_q_motion[pair][q_list], in_q_field);
      pair_s1_next[pair].dual_refs_equal_p = (p0.ref_pic == p1.ref_pic);
      pair_s1_next[pair].ref_equal[L00] = (p0.ref_pic == q0.ref_pic);
      pair_s1_next[pair].ref_equal[L11] = (p1.ref_pic == q1.ref_pic);
      pair_s1_next[pair].ref_equal[L01] = (p0.ref_pic == q1.ref_pic);
      pair_s1_next[pair].ref_equal[L10] = (p1.ref_pic == q0.ref_pic);
      pair_s1_next[pair].apart[L00] = far_apart(p0, q0, in_q_field);
      pair_s1_next[pair].apart[L11] = far_apart(p1, q1, in_q_field);
      pair_s1_next[pair].apart[L01] = far_apart(p0, q1, in_q_field);
      pair_s1_next[pair].apart[L10] = far_apart(p1, q0, in_q_field);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      out_valid <= 1'b0;
    end else if (clear) begin
      valid_s1  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_s1  <= in_valid;
      out_valid <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      pair_s1 <= pair_s1_next;
      tag_s1  <= in_tag;
    end
  end

  // strength, ITU-T H.264 clause 8.7.2.1
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      out_tag <= tag_s1;
      for (int pair = 0; pair < PAIRS; pair++) begin
        pair_s1_t s1;
        logic same_lists;
        logic crossed_lists;
        logic dual_motion;
        s1 = pair_s1[pair];
        same_lists = s1.ref_equal[L00] && s1.ref_equal[L11];
        crossed_lists = s1.ref_equal[L01] && s1.ref_equal[L10];
        if (s1.dual_refs_equal_p) begin
          dual_motion = (s1.apart[L00] || s1.apart[L11]) && (s1.apart[L01] || s1.apart[L10]);
        end else if (same_lists) begin
          dual_motion = s1.apart[L00] || s1.apart[L11];
        end else begin
          dual_motion = s1.apart[L01] || s1.apart[L10];
        end
        if (!s1.enable) begin
          out_bs[pair] <= 3'd0;
        end else if (s1.intra) begin
          out_bs[pair] <= s1.edge_strong ? 3'd4 : 3'd3;
        end else if (s1.coded) begin
          out_bs[pair] <= 3'd2;
        end else if (s1.mixed || s1.count_differs) begin
          out_bs[pair] <= 3'd1;
        end else if (s1.single) begin
          out_bs[pair] <= 3'(s1.single_ref_differs || s1.single_far);
        end else if (s1.dual) begin
          out_bs[pair] <= 3'(!(same_lists || crossed_lists) || dual_motion);
        end else begin
          out_bs[pair] <= 3'd0;
        end
      end
    end
  end

endmodule
