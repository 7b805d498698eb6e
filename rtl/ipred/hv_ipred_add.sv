module hv_ipred_add
  import hv_pkg::*;
  import hv_ipred_pkg::*;
(
    input  pix16_t                   pred_add_pix,
    input  logic   [15:0][RES_W-1:0] ram_add_res,
    input  logic                     pred_add_res_en,
    output pix16_t                   add_out_pix
);

  localparam int unsigned SUM_W = RES_W + 1;

  always_comb begin
    logic signed [SUM_W-1:0] sum;
    logic signed [RES_W-1:0] res;
    for (int p = 0; p < 16; p++) begin
      res = pred_add_res_en ? ram_add_res[p] : '0;
      sum = SUM_W'(signed'({1'b0, pred_add_pix[p]})) + SUM_W'(res);
      if (sum < 0) begin
        add_out_pix[p] = '0;
      end else if (sum > SUM_W'(255)) begin
        add_out_pix[p] = '1;
      end else begin
        add_out_pix[p] = sum[PIX_W-1:0];
      end
    end
  end

endmodule
