module hv_gl_cells_tb;

  logic clk = 1'b0;
  logic d = 1'b0;
  logic resetn = 1'b1;
  logic setn = 1'b1;
  logic asr_qn;
  logic plain_q;
  int errors = 0;

  DFFASRHQNx1_ASAP7_75t_R u_asr (
      .CLK(clk),
      .D(d),
      .QN(asr_qn),
      .RESETN(resetn),
      .SETN(setn)
  );

  DFFHQx4_ASAP7_75t_R u_plain (
      .CLK(clk),
      .D(d),
      .Q(plain_q)
  );

  task automatic edge_of_clock();
    #5 clk = 1'b1;
    #5 clk = 1'b0;
  endtask

  task automatic expect_q(input logic asr, input logic plain, input string step);
    #1;
    if (asr_qn !== ~asr || plain_q !== plain) begin
      $display("FAIL %s: DFFASRHQNx1 Q %b (expected %b), DFFHQx4 Q %b (expected %b)", step, ~asr_qn, asr,
               plain_q, plain);
      errors++;
    end
  endtask

  initial begin
    d = 1'b1;
    edge_of_clock();
    expect_q(1'b1, 1'b1, "load 1");

    // set and reset act without a clock edge and hold through one
    resetn = 1'b0;
    expect_q(1'b0, 1'b1, "reset asserted");
    edge_of_clock();
    expect_q(1'b0, 1'b1, "clock edge in reset");
    resetn = 1'b1;
    expect_q(1'b0, 1'b1, "reset released");
    edge_of_clock();
    expect_q(1'b1, 1'b1, "load 1 after reset");

    d = 1'b0;
    expect_q(1'b1, 1'b1, "D changed between edges");
    edge_of_clock();
    expect_q(1'b0, 1'b0, "load 0");
    setn = 1'b0;
    expect_q(1'b1, 1'b0, "set asserted");
    edge_of_clock();
    expect_q(1'b1, 1'b0, "clock edge in set");
    setn = 1'b1;
    edge_of_clock();
    expect_q(1'b0, 1'b0, "load 0 after set");

    if (errors == 0) $display("PASS sequential cell models");
    $finish;
  end

endmodule
