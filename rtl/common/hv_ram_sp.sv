module hv_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] addr,
    input  logic [WIDTH-1:0]  wr_data,
    output logic [WIDTH-1:0]  rd_data
);

  logic [WIDTH-1:0] storage[DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (wr_en) begin
        storage[addr] <= wr_data;
      end else begin
        rd_data <= storage[addr];
      end
    end
  end

endmodule
