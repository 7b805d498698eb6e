module hv_nbr_walk
  import hv_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                load,
    input  logic [  ADDR_W-1:0] base,
    input  logic [MB_DIM_W-1:0] cfg_width,
    input  logic                cfg_mbaff,
    input  logic                step,
    output logic [  ADDR_W-1:0] addr
);

  localparam int unsigned ENTRY_SHIFT = $clog2(DPB_MOTION_MB_BYTES);

  logic [  ADDR_W-1:0] top_addr;
  logic [  ADDR_W-1:0] bottom_addr;
  logic [  ADDR_W-1:0] row_bytes;
  logic [MB_DIM_W-1:0] x;
  logic                bottom;

  // macroblock m = y * width + x sits at base + 256 m, and an mbaff pair
  // visits the top and then the bottom macroblock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_addr <= '0;
      bottom_addr <= '0;
      row_bytes <= '0;
      x <= '0;
      bottom <= 1'b0;
    end else if (load) begin
      top_addr <= base;
      bottom_addr <= base + (ADDR_W'(cfg_width) << ENTRY_SHIFT);
      row_bytes <= (ADDR_W'(cfg_width) << ENTRY_SHIFT) + ADDR_W'(DPB_MOTION_MB_BYTES);
      x <= '0;
      bottom <= 1'b0;
    end else if (step) begin
      if (cfg_mbaff && !bottom) begin
        bottom <= 1'b1;
      end else begin
        bottom <= 1'b0;
        if (x + 1'b1 == cfg_width) begin
          x <= '0;
        end else begin
          x <= x + 1'b1;
        end
        if (cfg_mbaff && (x + 1'b1 == cfg_width)) begin
          top_addr <= bottom_addr + ADDR_W'(DPB_MOTION_MB_BYTES);
          bottom_addr <= bottom_addr + row_bytes;
        end else begin
          top_addr <= top_addr + ADDR_W'(DPB_MOTION_MB_BYTES);
          bottom_addr <= bottom_addr + ADDR_W'(DPB_MOTION_MB_BYTES);
        end
      end
    end
  end

  assign addr = bottom ? bottom_addr : top_addr;

endmodule
