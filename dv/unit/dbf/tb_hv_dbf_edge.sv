module tb_hv_dbf_edge
  import hv_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic [15:0]                 in_tag,
    input  logic                        in_chroma,
    input  logic [ 3:0][2:0]            in_bs,
    input  logic [ 5:0]                 in_index_a,
    input  logic [ 5:0]                 in_index_b,
    input  logic [ 3:0][7:0][PIX_W-1:0] in_pix,
    output logic                        out_valid,
    output logic [15:0]                 out_tag,
    output logic [ 3:0][7:0][PIX_W-1:0] out_pix
);

  logic [7:0] alpha;
  logic [4:0] beta;
  logic [2:0][4:0] tc0;

  hv_dbf_tbl u_tbl (
      .index_a(in_index_a),
      .index_b(in_index_b),
      .alpha  (alpha),
      .beta   (beta),
      .tc0    (tc0)
  );

  hv_dbf_edge #(
      .TAG_W(16),
      .LINES(4)
  ) u_edge (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (in_valid),
      .in_tag   (in_tag),
      .in_chroma(in_chroma),
      .in_bs    (in_bs),
      .in_alpha (alpha),
      .in_beta  (beta),
      .in_tc0   (tc0),
      .in_pix   (in_pix),
      .out_valid(out_valid),
      .out_tag  (out_tag),
      .out_pix  (out_pix)
  );

endmodule
