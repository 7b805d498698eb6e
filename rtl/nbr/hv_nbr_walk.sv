module hv_nbr_walk
  import hv_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                load,
    input  logic [  ADDR_W-1:0] base,
    input  logic [MB_DIM_W-1:0] cfg_width,
    input  logic                cfg_pair,
    input  logic                cfg_repeat,
    input  logic                cfg_skip_row,
    input  logic                cfg_bottom,
    input  logic                step,
    output logic [  ADDR_W-1:0] addr
);

  localparam int unsigned ENTRY_SHIFT = $clog2(DPB_MOTION_MB_BYTES);

  logic [  ADDR_W-1:0] top_addr;
  logic [  ADDR_W-1:0] bottom_addr;
  logic [  ADDR_W-1:0] row_top;
  logic [  ADDR_W-1:0] row_bottom;
  logic [  ADDR_W-1:0] row_bytes;
  logic [  ADDR_W-1:0] width_bytes;
  logic [MB_DIM_W-1:0] x;
  logic                bottom;
  logic                second_pass;
  logic                row_end;

  assign width_bytes = ADDR_W'(cfg_width) << ENTRY_SHIFT;
  assign row_end = (x + 1'b1 == cfg_width);

  // Macroblock m = y * width + x sits at base + 256 m. A pair walk visits the top and then the
  // bottom entry of each pair, and a repeated walk covers every pair row twice, once for each
  // frame row of a frame picture. A skipping walk takes every other row from row cfg_bottom on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_addr <= '0;
      bottom_addr <= '0;
      row_top <= '0;
      row_bottom <= '0;
      row_bytes <= '0;
      x <= '0;
      bottom <= 1'b0;
      second_pass <= 1'b0;
    end else if (load) begin
      top_addr <= (cfg_skip_row && cfg_bottom) ? base + width_bytes : base;
      bottom_addr <= base + width_bytes;
      row_top <= base;
      row_bottom <= base + width_bytes;
      row_bytes <= width_bytes + ADDR_W'(DPB_MOTION_MB_BYTES);
      x <= '0;
      bottom <= 1'b0;
      second_pass <= 1'b0;
    end else if (step) begin
      if (cfg_pair && !bottom) begin
        bottom <= 1'b1;
      end else begin
        bottom <= 1'b0;
        x <= row_end ? '0 : x + 1'b1;
        if (row_end && cfg_repeat && !second_pass) begin
          second_pass <= 1'b1;
          top_addr <= row_top;
          bottom_addr <= row_bottom;
        end else if (row_end && cfg_pair) begin
          second_pass <= 1'b0;
          top_addr <= bottom_addr + ADDR_W'(DPB_MOTION_MB_BYTES);
          bottom_addr <= bottom_addr + row_bytes;
          row_top <= bottom_addr + ADDR_W'(DPB_MOTION_MB_BYTES);
          row_bottom <= bottom_addr + row_bytes;
        end else if (row_end && cfg_skip_row) begin
          top_addr <= top_addr + row_bytes;
        end else begin
          top_addr <= top_addr + ADDR_W'(DPB_MOTION_MB_BYTES);
          bottom_addr <= bottom_addr + ADDR_W'(DPB_MOTION_MB_BYTES);
        end
      end
    end
  end

  assign addr = bottom ? bottom_addr : top_addr;

endmodule
