// assertions sample the reset synchronously through disable iff, which is harmless
/* verilator lint_off SYNCASYNCNET */
module hv_nbr_col_chk
  import hv_pkg::*;
#(
    parameter int unsigned RECS  = 4,
    parameter int unsigned CNT_W = 3,
    parameter int unsigned OUT_W = 7
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     clear,
    input logic       [MB_ADDR_W:0] entries,
    input logic                     col_valid,
    input logic                     col_ready,
    input mot_store_t               col,
    input logic                     rd_req_valid,
    input logic                     rd_req_ready,
    input mem_req_t                 rd_req,
    input logic                     rd_rsp_valid,
    input logic                     issue,
    input logic       [MB_ADDR_W:0] issued,
    input logic       [  CNT_W-1:0] reserved,
    input logic       [  CNT_W-1:0] filled,
    input logic                     rec_done,
    input logic       [  OUT_W-1:0] beats_out,
    input logic       [  OUT_W-1:0] stale,
    input logic                     cfg_pair,
    input logic                     cfg_field,
    input logic                     cfg_col_bottom,
    input logic                     col_load,
    input logic                     upper_field,
    input logic                     lower_field
);

  // handshakes hold until taken, a clear drops them
  a_col_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      col_valid && !col_ready |=> col_valid && $stable(
      col
  ));
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req
  ));

  // a read is issued only into a free slot and never past the picture
  a_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear) issue |-> reserved < CNT_W'(RECS));
  a_issue_count :
  assert property (@(posedge clk) disable iff (!rst_n || clear) issue |-> issued < entries);
  a_fill_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) filled <= reserved);
  a_done_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rec_done |-> filled < reserved);

  // every beat that comes back was asked for
  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_rsp_valid |-> (beats_out != '0) || (stale != '0));

  // a field picture takes the structure of the entry of the co-located parity
  a_col_structure :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      col_load && cfg_pair && cfg_field |=> col.flags[1] == $past(
      cfg_col_bottom ? lower_field : upper_field
  ));

  // bursts stay inside one 4 KB page
  a_req_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> (13'(rd_req.addr[11:0]) + ((13'(rd_req.len) + 13'd1) << 4)) <= 13'h1000);

endmodule

bind hv_nbr_col hv_nbr_col_chk #(
    .RECS (RECS),
    .CNT_W(CNT_W),
    .OUT_W(OUT_W)
) u_hv_nbr_col_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .entries       (entries),
    .col_valid     (col_valid),
    .col_ready     (col_ready),
    .col           (col),
    .rd_req_valid  (rd_req_valid),
    .rd_req_ready  (rd_req_ready),
    .rd_req        (rd_req),
    .rd_rsp_valid  (rd_rsp_valid),
    .issue         (issue),
    .issued        (issued),
    .reserved      (reserved),
    .filled        (filled),
    .rec_done      (rec_done),
    .beats_out     (beats_out),
    .stale         (stale),
    .cfg_pair      (cfg_pair),
    .cfg_field     (cfg_field),
    .cfg_col_bottom(cfg_col_bottom),
    .col_load      (col_load),
    .upper_field   (upper_rec.flags[1]),
    .lower_field   (lower_rec.flags[1])
);
/* verilator lint_on SYNCASYNCNET */
