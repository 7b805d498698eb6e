module hv_ram_check_tb #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned DEPTH = 32,
    parameter bit SINGLE_PORT = 1'b0,
    parameter int unsigned CYCLES = 20000,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
);

  logic                     clk;
  logic                     wr_en;
  logic        [ADDR_W-1:0] wr_addr;
  logic        [ WIDTH-1:0] wr_data;
  logic                     rd_en;
  logic        [ADDR_W-1:0] rd_addr;
  logic        [ WIDTH-1:0] rd_data;
  logic                     en;
  logic        [ADDR_W-1:0] addr;
  logic                     filling;
  int unsigned              cycle;
  int unsigned              errors;

  logic        [ WIDTH-1:0] expect_mem   [DEPTH];
  logic        [ WIDTH-1:0] expect_data;
  logic                     expect_valid;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int unsigned index = 0; index < WIDTH; index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom_range(DEPTH - 1, 0));
  endfunction

  // every word is written once before random traffic, so no read returns an unwritten word
  initial begin
    errors = 0;
    filling = 1'b1;
    expect_valid = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    addr = '0;
    wr_data = '0;
    for (int unsigned word_addr = 0; word_addr < DEPTH; word_addr++) begin
      @(negedge clk);
      wr_en = 1'b1;
      en = 1'b1;
      wr_addr = ADDR_W'(word_addr);
      addr = ADDR_W'(word_addr);
      wr_data = random_word();
    end
    @(negedge clk);
    filling = 1'b0;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      wr_en = ($urandom_range(3, 0) != 0);
      rd_en = ($urandom_range(3, 0) != 0);
      wr_addr = random_addr();
      wr_data = random_word();
      rd_addr = ($urandom_range(3, 0) == 0) ? wr_addr : random_addr();
      en = ($urandom_range(3, 0) != 0);
      addr = random_addr();
    end

    repeat (2) @(negedge clk);
    if (errors != 0) begin
      $display("FAIL %0d mismatches, %0d x %0d", errors, DEPTH, WIDTH);
      $fatal(1);
    end
    $display("PASS %0d x %0d %s, %0d cycles", DEPTH, WIDTH, SINGLE_PORT ? "sp" : "1r1w", CYCLES);
    $finish;
  end

  // reference behaviour
  always @(posedge clk) begin
    if (SINGLE_PORT) begin
      if (en) begin
        if (wr_en) begin
          expect_mem[addr] <= wr_data;
        end else begin
          expect_data  <= expect_mem[addr];
          expect_valid <= 1'b1;
        end
      end
    end else begin
      if (wr_en) begin
        expect_mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        expect_data  <= expect_mem[rd_addr];
        expect_valid <= 1'b1;
      end
    end
  end

  always @(negedge clk) begin
    if (!filling && expect_valid && (rd_data !== expect_data)) begin
      errors <= errors + 1;
      if (errors < 10) begin
        $display("mismatch at cycle %0d: got %h expected %h", cycle, rd_data, expect_data);
      end
    end
  end

  if (SINGLE_PORT) begin : g_sp
    hv_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk    (clk),
        .en     (en),
        .wr_en  (wr_en),
        .addr   (addr),
        .wr_data(wr_data),
        .rd_data(rd_data)
    );
  end else begin : g_1r1w
    hv_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end

endmodule
