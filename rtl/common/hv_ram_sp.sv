module hv_ram_sp #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

  // arrays above the flop limit of the asap7 flow become single-port sram macros
`ifdef HV_ASAP7_MACROS
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH > FLOP_MAX_BITS);

  // fakeram7 sizes, with the outline in 10 nm units
  localparam int unsigned MACRO_COUNT = 9;
  localparam int unsigned MACRO_DEPTH[MACRO_COUNT] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int unsigned MACRO_WIDTH[MACRO_COUNT] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam int unsigned MACRO_SIZE_X[MACRO_COUNT] = '{
      551,
      1311,
      1463,
      3325,
      1672,
      836,
      893,
      3325,
      2033
  };
  localparam int unsigned MACRO_SIZE_Y[MACRO_COUNT] = '{
      1120,
      600,
      600,
      4680,
      2160,
      4200,
      4200,
      8400,
      16660
  };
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

  // a write leaves the read data unchanged
  if (!USE_MACRO) begin : g_array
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

    logic [TILE_ADDR_W-1:0]                  tile_addr;
    logic [      ROW_W-1:0]                  row;
    logic [      ROW_W-1:0]                  rd_row_q;
    logic [COLS*TILE_W-1:0]                  wr_data_wide;
    /* verilator lint_off UNUSEDSIGNAL */
    // padding columns of the last tile are never read
    logic [       ROWS-1:0][COLS*TILE_W-1:0] rd_data_rows;
    /* verilator lint_on UNUSEDSIGNAL */

    assign tile_addr = TILE_ADDR_W'(addr);
    if (ROWS > 1) begin : g_rows
      assign row = addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign row = '0;
    end
    assign wr_data_wide = (COLS * TILE_W)'(wr_data);

    // row of the last read, so the output holds across writes and idle cycles
    always_ff @(posedge clk) begin
      if (en && !wr_en) begin
        rd_row_q <= row;
      end
    end

    assign rd_data = rd_data_rows[rd_row_q][WIDTH-1:0];

    for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : g_row
      logic hit;

      assign hit = en && (row == ROW_W'(unsigned'(tile_row)));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO == 0) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (hit),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_data_wide[col*TILE_W+:TILE_W]),
              .rd_out (rd_data_rows[tile_row][col*TILE_W+:TILE_W])
          );
        end else if (MACRO == 1) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (hit),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_data_wide[col*TILE_W+:TILE_W]),
              .rd_out (rd_data_rows[tile_row][col*TILE_W+:TILE_W])
          );
        end else if (MACRO == 2) begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (hit),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_data_wide[col*TILE_W+:TILE_W]),
              .rd_out (rd_data_rows[tile_row][col*TILE_W+:TILE_W])
          );
        end else if (MACRO == 3) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (hit),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_data_wide[col*TILE_W+:TILE_W]),
              .rd_out (rd_data_rows[tile_row][col*TILE_W+:TILE_W])
          );
        end else if (MACRO == 4) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (hit),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_data_wide[col*TILE_W+:TILE_W]),
              .rd_out (rd_data_rows[tile_row][col*TILE_W+:TILE_W])
          );
        end else if (MACRO == 5) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (hit),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_data_wide[col*TILE_W+:TILE_W]),
              .rd_out (rd_data_rows[tile_row][col*TILE_W+:TILE_W])
          );
        end else if (MACRO == 6) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (hit),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_data_wide[col*TILE_W+:TILE_W]),
              .rd_out (rd_data_rows[tile_row][col*TILE_W+:TILE_W])
          );
        end else if (MACRO == 7) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (hit),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_data_wide[col*TILE_W+:TILE_W]),
              .rd_out (rd_data_rows[tile_row][col*TILE_W+:TILE_W])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (hit),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_data_wide[col*TILE_W+:TILE_W]),
              .rd_out (rd_data_rows[tile_row][col*TILE_W+:TILE_W])
          );
        end
      end
    end
  end
`endif

endmodule
