module hv_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // arrays above the flop limit of the asap7 flow become register-file macros
`ifdef HV_ASAP7_MACROS
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH > FLOP_MAX_BITS);

  // fakeregfile sizes, with the outline in 10 nm units
  localparam int unsigned MACRO_COUNT = 3;
  localparam int unsigned MACRO_DEPTH[MACRO_COUNT] = '{32, 64, 128};
  localparam int unsigned MACRO_WIDTH[MACRO_COUNT] = '{46, 64, 64};
  localparam int unsigned MACRO_SIZE_X[MACRO_COUNT] = '{608, 836, 836};
  localparam int unsigned MACRO_SIZE_Y[MACRO_COUNT] = '{1680, 2800, 3360};
  localparam int unsigned HALO = 200;

  // the cheapest tiling counts the placement halo, so few large macros win over many small ones
  function automatic int unsigned pick_macro();
    longint unsigned best_cost;
    int unsigned best;
    best_cost = '1;
    best = 0;
    for (int unsigned index = 0; index < MACRO_COUNT; index++) begin
      int unsigned cols;
      int unsigned rows;
      longint unsigned cost;
      cols = (WIDTH + MACRO_WIDTH[index] - 1) / MACRO_WIDTH[index];
      rows = (DEPTH + MACRO_DEPTH[index] - 1) / MACRO_DEPTH[index];
      cost = 64'(cols * rows) * 64'(MACRO_SIZE_X[index] + 2 * HALO) *
          64'(MACRO_SIZE_Y[index] + 2 * HALO);
      if (cost < best_cost) begin
        best_cost = cost;
        best = index;
      end
    end
    return best;
  endfunction
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // a read of the address being written returns the old contents
  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        storage[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= storage[rd_addr];
      end
    end
  end

`ifdef HV_ASAP7_MACROS
  if (USE_MACRO) begin : g_macro
    localparam int unsigned MACRO = pick_macro();
    localparam int unsigned TILE_W = MACRO_WIDTH[MACRO];
    localparam int unsigned TILE_DEPTH = MACRO_DEPTH[MACRO];
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [TILE_ADDR_W-1:0]                  wr_tile_addr;
    logic [TILE_ADDR_W-1:0]                  rd_tile_addr;
    logic [      ROW_W-1:0]                  wr_row;
    logic [      ROW_W-1:0]                  rd_row;
    logic [      ROW_W-1:0]                  rd_row_q;
    logic [COLS*TILE_W-1:0]                  wr_data_wide;
    /* verilator lint_off UNUSEDSIGNAL */
    // padding columns of the last tile are never read
    logic [       ROWS-1:0][COLS*TILE_W-1:0] rd_data_rows;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wr_tile_addr = TILE_ADDR_W'(wr_addr);
    assign rd_tile_addr = TILE_ADDR_W'(rd_addr);
    if (ROWS > 1) begin : g_rows
      assign wr_row = wr_addr[ADDR_W-1:TILE_ADDR_W];
      assign rd_row = rd_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end
    assign wr_data_wide = (COLS * TILE_W)'(wr_data);

    // row of the last read, so the output holds while rd_en is low
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    assign rd_data = rd_data_rows[rd_row_q][WIDTH-1:0];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic wr_hit;
      logic rd_hit;

      assign wr_hit = wr_en && (wr_row == ROW_W'(unsigned'(row)));
      assign rd_hit = rd_en && (rd_row == ROW_W'(unsigned'(row)));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (rd_hit),
              .wen_in   (wr_hit),
              .raddr_in (rd_tile_addr),
              .waddr_in (wr_tile_addr),
              .wdata_in (wr_data_wide[col*TILE_W+:TILE_W]),
              .wmask_in ('1),
              .rdata_out(rd_data_rows[row][col*TILE_W+:TILE_W])
          );
        end else if (MACRO == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (rd_hit),
              .wen_in   (wr_hit),
              .raddr_in (rd_tile_addr),
              .waddr_in (wr_tile_addr),
              .wdata_in (wr_data_wide[col*TILE_W+:TILE_W]),
              .wmask_in ('1),
              .rdata_out(rd_data_rows[row][col*TILE_W+:TILE_W])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (rd_hit),
              .wen_in   (wr_hit),
              .raddr_in (rd_tile_addr),
              .waddr_in (wr_tile_addr),
              .wdata_in (wr_data_wide[col*TILE_W+:TILE_W]),
              .wmask_in ('1),
              .rdata_out(rd_data_rows[row][col*TILE_W+:TILE_W])
          );
        end
      end
    end
  end
`endif

endmodule
