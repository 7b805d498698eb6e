module fakeregfile_64x64 #(
    localparam int unsigned WIDTH  = 64,
    localparam int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = 6
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] raddr_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in,
    output logic [ WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] storage[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (wdata_in & wmask_in) | (storage[waddr_in] & ~wmask_in);
    end
  end

  // a read of the address being written returns the old contents
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage[raddr_in];
    end
  end

endmodule
