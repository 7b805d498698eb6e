// assertions sample the reset synchronously through disable iff, which is harmless
/* verilator lint_off SYNCASYNCNET */
module hv_nbr_store_chk
  import hv_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       clear,
    input logic       rec_valid,
    input logic       rec_ready,
    input mot_store_t rec,
    input logic       wr_req_valid,
    input logic       wr_req_ready,
    input mem_req_t   wr_req,
    input logic       wr_data_valid,
    input logic       wr_data_ready,
    input mem_wdata_t wr_data,
    input logic       held,
    input logic       beat_take
);

  // handshakes hold until taken, a clear drops them
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      rec_valid && !rec_ready |=> rec_valid && $stable(
      rec
  ));
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req
  ));
  a_wd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      wr_data_valid && !wr_data_ready |=> wr_data_valid && $stable(
      wr_data
  ));

  // a request goes out only with its entry held, and the entry stays until
  // its last beat is taken
  a_req_with_data :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid |-> held);
  a_held_until_sent :
  assert property (@(posedge clk) disable iff (!rst_n || clear) held && !beat_take |=> held);

  // bursts stay inside one 4 KB page and on 128-byte entry halves
  a_req_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid |-> (13'(wr_req.addr[11:0]) + ((13'(wr_req.len) + 13'd1) << 4)) <= 13'h1000);
  a_req_align :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid |-> wr_req.addr[6:0] == '0);

endmodule

bind hv_nbr_store hv_nbr_store_chk u_hv_nbr_store_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .rec_valid    (rec_valid),
    .rec_ready    (rec_ready),
    .rec          (rec),
    .wr_req_valid (wr_req_valid),
    .wr_req_ready (wr_req_ready),
    .wr_req       (wr_req),
    .wr_data_valid(wr_data_valid),
    .wr_data_ready(wr_data_ready),
    .wr_data      (wr_data),
    .held         (held),
    .beat_take    (beat_take)
);
/* verilator lint_on SYNCASYNCNET */
