// assertions sample the reset synchronously through disable iff, which is harmless
/* verilator lint_off SYNCASYNCNET */
module hv_fifo_chk #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [COUNT_W-1:0] count
);

  // a producer must hold its payload until taken
  property hold_until_taken(logic v, logic r, logic [WIDTH-1:0] d);
    @(posedge clk) disable iff (!rst_n || clear) v && !r |=> v && $stable(
        d
    );
  endproperty

  a_in_hold :
  assert property (hold_until_taken(in_valid, in_ready, in_data));
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (count == COUNT_W'(DEPTH)) |-> !in_ready);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !out_valid);
  a_valid_while_stored :
  assert property (@(posedge clk) disable iff (!rst_n) (count != '0) |-> out_valid);
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_ready && out_valid |-> count != '0);

endmodule

bind hv_fifo hv_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_hv_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count(count)
);
/* verilator lint_on SYNCASYNCNET */
