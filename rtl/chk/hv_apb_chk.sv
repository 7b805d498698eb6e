// assertions sample the reset synchronously through disable iff, which is harmless
/* verilator lint_off SYNCASYNCNET */
module hv_apb_chk #(
    parameter int unsigned ADDR_W   = 16,
    parameter int unsigned MAX_WAIT = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic [ADDR_W-1:0] paddr,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [      31:0] pwdata,
    input logic [       3:0] pstrb,
    input logic [      31:0] prdata,
    input logic              pready,
    input logic              pslverr
);

  localparam int unsigned WAIT_W = $clog2(MAX_WAIT + 2);

  logic [WAIT_W-1:0] wait_q;
  logic access;

  assign access = psel && penable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (access && !pready) begin
      if (wait_q != WAIT_W'(MAX_WAIT + 1)) wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  // requester side
  a_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);
  a_enable_needs_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> $past(
      psel
  ) && !($past(
      penable
  ) && $past(
      pready
  )));
  a_hold_during_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !(penable && pready) |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));
  a_release_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n) access && pready |=> !penable);

  // completer side
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q <= WAIT_W'(MAX_WAIT));
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready && access);
  // from the second cycle of reset, because a simulation that starts with the reset low sees no
  // falling edge and the flops take their reset values at the first clock
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready);
  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) access && pready && !pwrite |-> !$isunknown(
      prdata
  ));

endmodule
/* verilator lint_on SYNCASYNCNET */
