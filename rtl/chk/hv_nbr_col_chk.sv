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
    input logic                     cfg_bottom,
    input logic                     cfg_col_bottom,
    input logic                     col_load,
    input logic       [        7:0] upper_flags,
    input logic       [        7:0] lower_flags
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

  // Byte 136 of a field picture's record: the flags of a field picture's entry or, over a
  // field pair of a frame, those of the entry of the current parity. A record combined from
  // a frame pair is intra only when both entries are.
  logic [7:0] named_flags;
  logic [7:0] own_flags;
  logic [7:0] field_pic_flags;

  assign named_flags = cfg_col_bottom ? lower_flags : upper_flags;
  assign own_flags = cfg_bottom ? lower_flags : upper_flags;
  assign field_pic_flags = named_flags[2] ? named_flags :
      named_flags[1] ? own_flags : {7'd0, upper_flags[0] && lower_flags[0]};

  a_col_structure :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      col_load && cfg_pair && cfg_field |=> col.flags == $past(
      field_pic_flags
  ));

  // a frame picture over a field pair gets a combined record, which names no field picture
  a_col_combined :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      col_load && cfg_pair && !cfg_field && upper_flags[1] |=> col.flags == $past(
      {6'd0, 1'b1, upper_flags[0] && lower_flags[0]}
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
    .cfg_bottom    (cfg_bottom),
    .cfg_col_bottom(cfg_col_bottom),
    .col_load      (col_load),
    .upper_flags   (upper_rec.flags),
    .lower_flags   (lower_rec.flags)
);
/* verilator lint_on SYNCASYNCNET */
