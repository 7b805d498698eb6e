module hv_dbf_param
  import hv_pkg::*;
#(
    parameter int unsigned TAG_W = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic                         in_valid,
    input  logic        [TAG_W-1:0]      in_tag,
    input  logic                         in_chroma,
    input  logic        [ QP_W-1:0]      in_qp_p,
    input  logic        [ QP_W-1:0]      in_qp_q,
    input  logic signed [      4:0]      in_chroma_qp_offset,
    input  logic signed [      3:0]      in_alpha_offset_div2,
    input  logic signed [      3:0]      in_beta_offset_div2,
    output logic                         out_valid,
    output logic        [TAG_W-1:0]      out_tag,
    output logic        [      7:0]      out_alpha,
    output logic        [      4:0]      out_beta,
    output logic        [      2:0][4:0] out_tc0
);

  localparam int unsigned NUM_QP = 52;
  localparam logic signed [7:0] QP_MAX = 8'sd51;

  // ITU-T H.264, Table 8-15, QPc for qPI from 0 to 51
  localparam logic [QP_W-1:0] CHROMA_QP_TABLE[NUM_QP] = '{
      6'd0,
      6'd1,
      6'd2,
      6'd3,
      6'd4,
      6'd5,
      6'd6,
      6'd7,
      6'd8,
      6'd9,
      6'd10,
      6'd11,
      6'd12,
      6'd13,
      6'd14,
      6'd15,
      6'd16,
      6'd17,
      6'd18,
      6'd19,
      6'd20,
      6'd21,
      6'd22,
      6'd23,
      6'd24,
      6'd25,
      6'd26,
      6'd27,
      6'd28,
      6'd29,
      6'd29,
      6'd30,
      6'd31,
      6'd32,
      6'd32,
      6'd33,
      6'd34,
      6'd34,
      6'd35,
      6'd35,
      6'd36,
      6'd36,
      6'd37,
      6'd37,
      6'd37,
      6'd38,
      6'd38,
      6'd38,
      6'd39,
      6'd39,
      6'd39,
      6'd39
  };

  function automatic logic [QP_W-1:0] clip_qp(input logic signed [7:0] value);
    if (value < 0) begin
      return '0;
    end
    if (value > QP_MAX) begin
      return QP_W'(QP_MAX);
    end
    return value[QP_W-1:0];
  endfunction

  function automatic logic [QP_W-1:0] chroma_qp(input logic [QP_W-1:0] qpi);
    return CHROMA_QP_TABLE[(qpi>QP_W'(NUM_QP-1))?QP_W'(NUM_QP-1) : qpi];
  endfunction

  logic        [      3:0]      valid_pipe;
  logic        [TAG_W-1:0]      tag_s1;
  logic        [TAG_W-1:0]      tag_s2;
  logic        [TAG_W-1:0]      tag_s3;
  logic                         chroma_s1;
  logic        [ QP_W-1:0]      qpi_p_s1;
  logic        [ QP_W-1:0]      qpi_q_s1;
  logic signed [      4:0]      offset_a_s1;
  logic signed [      4:0]      offset_b_s1;
  logic signed [      4:0]      offset_a_s2;
  logic signed [      4:0]      offset_b_s2;
  logic        [ QP_W-1:0]      qp_av_s2;
  logic        [ QP_W-1:0]      index_a_s3;
  logic        [ QP_W-1:0]      index_b_s3;
  logic        [ QP_W-1:0]      qp_p_side;
  logic        [ QP_W-1:0]      qp_q_side;
  // the rounding shift drops bit 0
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [   QP_W:0]      qp_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      7:0]      alpha;
  logic        [      4:0]      beta;
  logic        [      2:0][4:0] tc0;

  // valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else if (clear) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[2:0], in_valid};
    end
  end

  // chroma qPI
  always_ff @(posedge clk) begin
    if (in_valid) begin
      tag_s1 <= in_tag;
      chroma_s1 <= in_chroma;
      qpi_p_s1 <= in_chroma ? clip_qp(
          8'(signed'({2'b0, in_qp_p})) + 8'(in_chroma_qp_offset)
      ) : in_qp_p;
      qpi_q_s1 <= in_chroma ? clip_qp(
          8'(signed'({2'b0, in_qp_q})) + 8'(in_chroma_qp_offset)
      ) : in_qp_q;
      offset_a_s1 <= {in_alpha_offset_div2, 1'b0};
      offset_b_s1 <= {in_beta_offset_div2, 1'b0};
    end
  end

  // qPav
  assign qp_p_side = chroma_s1 ? chroma_qp(qpi_p_s1) : qpi_p_s1;
  assign qp_q_side = chroma_s1 ? chroma_qp(qpi_q_s1) : qpi_q_s1;
  assign qp_sum = (QP_W + 1)'(qp_p_side) + (QP_W + 1)'(qp_q_side) + (QP_W + 1)'(1);

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      tag_s2 <= tag_s1;
      qp_av_s2 <= qp_sum[QP_W:1];
      offset_a_s2 <= offset_a_s1;
      offset_b_s2 <= offset_b_s1;
    end
  end

  // indexA and indexB
  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      tag_s3 <= tag_s2;
      index_a_s3 <= clip_qp(8'(signed'({2'b0, qp_av_s2})) + 8'(offset_a_s2));
      index_b_s3 <= clip_qp(8'(signed'({2'b0, qp_av_s2})) + 8'(offset_b_s2));
    end
  end

  hv_dbf_tbl u_tbl (
      .index_a(index_a_s3),
      .index_b(index_b_s3),
      .alpha  (alpha),
      .beta   (beta),
      .tc0    (tc0)
  );

  // table outputs
  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      out_tag   <= tag_s3;
      out_alpha <= alpha;
      out_beta  <= beta;
      out_tc0   <= tc0;
    end
  end

  assign out_valid = valid_pipe[3];

endmodule
