// assertions sample the reset synchronously through disable iff, which is harmless
/* verilator lint_off SYNCASYNCNET */
module hv_ipred_chk
  import hv_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        cmd_eng_clear,
    input logic        ipred_cmd_idle,
    input logic        itq_ipred_res_valid,
    input logic        ipred_itq_res_ready,
    input res_blk_t    itq_ipred_res,
    input logic        itq_ipred_mb_valid,
    input logic        ipred_itq_mb_ready,
    input mb_res_t     itq_ipred_mb,
    input logic        ipred_nbr_unf_wr_valid,
    input logic        nbr_ipred_unf_wr_ready,
    input nbr_unf_t    ipred_nbr_unf_wr,
    input logic        nbr_ipred_unf_up_valid,
    input logic        ipred_nbr_unf_up_ready,
    input nbr_unf_up_t nbr_ipred_unf_up,
    input logic        ipred_dbf_pix_valid,
    input logic        dbf_ipred_pix_ready,
    input pix_blk_t    ipred_dbf_pix,
    input logic        ipred_dbf_mb_valid,
    input logic        dbf_ipred_mb_ready,
    input mb_rec_t     ipred_dbf_mb,
    input logic        pred_add_valid,
    input logic        pix_in_ready
);

  localparam int unsigned BLK_COUNT_W = $clog2(NUM_PIX_BLKS + 1);

  // blocks of the current record already sent
  logic [BLK_COUNT_W-1:0] blocks_sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocks_sent <= '0;
    end else if (cmd_eng_clear) begin
      blocks_sent <= '0;
    end else if (ipred_dbf_mb_valid && dbf_ipred_mb_ready) begin
      blocks_sent <= '0;
    end else if (ipred_dbf_pix_valid && dbf_ipred_pix_ready) begin
      blocks_sent <= blocks_sent + 1'b1;
    end
  end

  // handshakes hold until taken, on both sides
  property hold_until_taken(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n || cmd_eng_clear) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_res_hold :
  assert property (hold_until_taken(itq_ipred_res_valid, ipred_itq_res_ready, itq_ipred_res));
  a_mb_in_hold :
  assert property (hold_until_taken(itq_ipred_mb_valid, ipred_itq_mb_ready, itq_ipred_mb));
  a_up_hold :
  assert property (hold_until_taken(
      nbr_ipred_unf_up_valid, ipred_nbr_unf_up_ready, nbr_ipred_unf_up
  ));
  a_wr_hold :
  assert property (hold_until_taken(
      ipred_nbr_unf_wr_valid, nbr_ipred_unf_wr_ready, ipred_nbr_unf_wr
  ));
  a_pix_hold :
  assert property (hold_until_taken(ipred_dbf_pix_valid, dbf_ipred_pix_ready, ipred_dbf_pix));
  a_mb_out_hold :
  assert property (hold_until_taken(ipred_dbf_mb_valid, dbf_ipred_mb_ready, ipred_dbf_mb));

  // blocks leave in index order, every block before the record
  a_pix_order :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      ipred_dbf_pix_valid |-> ipred_dbf_pix.blk == BLK_IDX_W'(blocks_sent));
  a_rec_complete :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      ipred_dbf_mb_valid |-> blocks_sent == BLK_COUNT_W'(NUM_PIX_BLKS));

  // the issue credit never lets the pixel fifo refuse a block
  a_pix_credit :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      pred_add_valid |-> pix_in_ready);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      ipred_cmd_idle |-> !ipred_dbf_pix_valid && !ipred_dbf_mb_valid && !ipred_nbr_unf_wr_valid);
  a_wr_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      ipred_nbr_unf_wr_valid |-> ipred_nbr_unf_wr.reserved == '0);
  a_motion_zero :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      ipred_dbf_mb_valid |-> ipred_dbf_mb.motion == '0);

endmodule

bind hv_ipred hv_ipred_chk u_hv_ipred_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_eng_clear(cmd_eng_clear),
    .ipred_cmd_idle(ipred_cmd_idle),
    .itq_ipred_res_valid(itq_ipred_res_valid),
    .ipred_itq_res_ready(ipred_itq_res_ready),
    .itq_ipred_res(itq_ipred_res),
    .itq_ipred_mb_valid(itq_ipred_mb_valid),
    .ipred_itq_mb_ready(ipred_itq_mb_ready),
    .itq_ipred_mb(itq_ipred_mb),
    .ipred_nbr_unf_wr_valid(ipred_nbr_unf_wr_valid),
    .nbr_ipred_unf_wr_ready(nbr_ipred_unf_wr_ready),
    .ipred_nbr_unf_wr(ipred_nbr_unf_wr),
    .nbr_ipred_unf_up_valid(nbr_ipred_unf_up_valid),
    .ipred_nbr_unf_up_ready(ipred_nbr_unf_up_ready),
    .nbr_ipred_unf_up(nbr_ipred_unf_up),
    .ipred_dbf_pix_valid(ipred_dbf_pix_valid),
    .dbf_ipred_pix_ready(dbf_ipred_pix_ready),
    .ipred_dbf_pix(ipred_dbf_pix),
    .ipred_dbf_mb_valid(ipred_dbf_mb_valid),
    .dbf_ipred_mb_ready(dbf_ipred_mb_ready),
    .ipred_dbf_mb(ipred_dbf_mb),
    .pred_add_valid(pred_add_valid),
    .pix_in_ready(pix_in_ready)
);
/* verilator lint_on SYNCASYNCNET */
