module hv_fifo_check_tb #(
    parameter  int unsigned WIDTH   = 145,
    parameter  int unsigned DEPTH   = 32,
    parameter  int unsigned CYCLES  = 20000,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
);

  logic                      clk;
  logic                      rst_n;
  logic                      clear;
  logic                      in_valid;
  logic                      in_ready;
  logic        [  WIDTH-1:0] in_data;
  logic                      out_valid;
  logic                      out_ready;
  logic        [  WIDTH-1:0] out_data;
  logic        [COUNT_W-1:0] count;
  int unsigned               errors;
  int unsigned               popped;
  int unsigned               gaps;
  logic                      in_taken;
  logic        [  WIDTH-1:0] expect_queue[$];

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

  // bursts of either side being idle let the fifo run both full and empty
  initial begin
    errors = 0;
    popped = 0;
    gaps = 0;
    rst_n = 1'b0;
    clear = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (!in_valid || in_taken) begin
        in_valid = ((cycle / 500) % 3 == 1) ? 1'b0 : ($urandom_range(3, 0) != 0);
        in_data  = random_word();
      end
      out_ready = ((cycle / 700) % 3 == 2) ? 1'b0 : ($urandom_range(3, 0) != 0);
      clear = ($urandom_range(4999, 0) == 0);
      if (clear) begin
        in_valid = 1'b0;
      end
    end

    repeat (2) @(negedge clk);
    if (errors != 0 || gaps != 0 || popped < CYCLES / 4) begin
      $display("FAIL %0d mismatches, %0d gaps in out_valid, %0d words, fifo %0d x %0d", errors,
               gaps, popped, DEPTH, WIDTH);
      $fatal(1);
    end
    $display("PASS fifo %0d x %0d, %0d words", DEPTH, WIDTH, popped);
    $finish;
  end

  // the producer moves on only after a handshake at the clock edge, because in_ready can rise
  // between edges after a pop
  always @(posedge clk) begin
    in_taken <= in_valid && in_ready;
  end

  // reference queue
  always @(posedge clk) begin
    if (rst_n && clear) begin
      expect_queue.delete();
    end else if (rst_n) begin
      if (count != COUNT_W'(expect_queue.size())) begin
        errors <= errors + 1;
      end
      if (out_valid != (expect_queue.size() != 0)) begin
        gaps <= gaps + 1;
      end
      if (out_valid && out_ready) begin
        popped <= popped + 1;
        if (expect_queue.size() == 0 || out_data !== expect_queue[0]) begin
          errors <= errors + 1;
        end
        if (expect_queue.size() != 0) begin
          void'(expect_queue.pop_front());
        end
      end
      if (in_valid && in_ready) begin
        expect_queue.push_back(in_data);
      end
    end
  end

  hv_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

endmodule
