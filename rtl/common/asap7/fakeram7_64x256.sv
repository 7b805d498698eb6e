module fakeram7_64x256 #(
    localparam int unsigned WIDTH  = 256,
    localparam int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = 6
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] storage[DEPTH];

  // the output holds during a write, which hv_ram_sp relies on
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        storage[addr_in] <= wd_in;
      end else begin
        rd_out <= storage[addr_in];
      end
    end
  end

endmodule
