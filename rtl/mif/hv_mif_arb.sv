module hv_mif_arb #(
    parameter int unsigned NUM = 4,
    parameter logic [NUM-1:0] HIGH = '0,
    localparam int unsigned IDX_W = (NUM > 1) ? $clog2(NUM) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [  NUM-1:0] req,
    input  logic             take,
    output logic [  NUM-1:0] grant,
    output logic [IDX_W-1:0] grant_idx,
    output logic             grant_any
);

  logic [NUM-1:0] req_high;
  logic [NUM-1:0] req_low;
  logic [NUM-1:0] level_req;
  logic           level_high;
  logic [NUM-1:0] level_mask;
  logic [NUM-1:0] mask_high;
  logic [NUM-1:0] mask_low;
  logic [NUM-1:0] masked;
  logic [NUM-1:0] after_grant;

  function automatic logic [NUM-1:0] lowest(input logic [NUM-1:0] value);
    return value & (~value + 1'b1);
  endfunction

  // two levels, round robin inside each
  assign req_high = req & HIGH;
  assign req_low = req & ~HIGH;
  assign level_high = (req_high != '0);
  assign level_req = level_high ? req_high : req_low;
  assign level_mask = level_high ? mask_high : mask_low;
  assign masked = level_req & level_mask;
  assign grant = (masked != '0) ? lowest(masked) : lowest(level_req);
  assign grant_any = (req != '0);

  always_comb begin
    grant_idx = '0;
    for (int i = 0; i < NUM; i++) begin
      if (grant[i]) begin
        grant_idx = grant_idx | IDX_W'(i);
      end
    end
  end

  // requesters strictly above the winner go first next time
  assign after_grant = ~(grant | (grant - 1'b1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_high <= '0;
      mask_low  <= '0;
    end else if (take && grant_any) begin
      if (level_high) begin
        mask_high <= after_grant;
      end else begin
        mask_low <= after_grant;
      end
    end
  end

endmodule
