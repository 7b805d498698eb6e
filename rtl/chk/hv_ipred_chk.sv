// assertions sample the reset synchronously through disable iff, which is harmless
/* verilator lint_off SYNCASYNCNET */
module hv_ipred_chk
  import hv_pkg::*;
#(
    parameter bit INTER_EN = 1'b1,
    parameter int unsigned MOT_DEPTH = 2
) (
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
    input logic        interp_ipred_pred_valid,
    input logic        ipred_interp_pred_ready,
    input pix_blk_t    interp_ipred_pred,
    input logic        mvp_ipred_mot_valid,
    input logic        ipred_mvp_mot_ready,
    input mb_motion_t  mvp_ipred_mot,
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
    input logic        pix_in_ready,
    input logic        cfg_conceal_copy,
    input logic        cfg_mbaff,
    input logic        seq_out_done,
    input mb_kind_e    seq_out_kind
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

  // predicted blocks: position in the stream and count in the current macroblock
  localparam int unsigned MOT_COUNT_W = $clog2(MOT_DEPTH + 2);

  logic pred_take;
  logic [BLK_IDX_W-1:0] pred_next_blk;
  logic [BLK_COUNT_W-1:0] mb_pred_blocks;
  logic out_predicted;

  assign pred_take = interp_ipred_pred_valid && ipred_interp_pred_ready;
  assign out_predicted = INTER_EN && ((seq_out_kind == MB_P) || (seq_out_kind == MB_B)
      || (seq_out_kind == MB_P_SKIP) || (seq_out_kind == MB_B_SKIP)
      || (seq_out_kind == MB_CONCEAL && cfg_conceal_copy));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_next_blk  <= '0;
      mb_pred_blocks <= '0;
    end else if (cmd_eng_clear) begin
      pred_next_blk  <= '0;
      mb_pred_blocks <= '0;
    end else begin
      if (pred_take) begin
        pred_next_blk <= (pred_next_blk == BLK_IDX_W'(NUM_PIX_BLKS - 1)) ? '0 : pred_next_blk + 1'b1;
      end
      if (seq_out_done) begin
        mb_pred_blocks <= BLK_COUNT_W'(pred_take);
      end else if (pred_take) begin
        mb_pred_blocks <= mb_pred_blocks + 1'b1;
      end
    end
  end

  // motion records taken and not yet sent with a macroblock record
  logic mot_take;
  logic rec_send;
  logic [MOT_COUNT_W-1:0] mot_ahead;

  assign mot_take = mvp_ipred_mot_valid && ipred_mvp_mot_ready;
  assign rec_send = INTER_EN && ipred_dbf_mb_valid && dbf_ipred_mb_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mot_ahead <= '0;
    end else if (cmd_eng_clear) begin
      mot_ahead <= '0;
    end else if (mot_take != rec_send) begin
      mot_ahead <= mot_take ? mot_ahead + 1'b1 : mot_ahead - 1'b1;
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
  a_pred_hold :
  assert property (hold_until_taken(
      interp_ipred_pred_valid, ipred_interp_pred_ready, interp_ipred_pred
  ));
  a_mot_hold :
  assert property (hold_until_taken(mvp_ipred_mot_valid, ipred_mvp_mot_ready, mvp_ipred_mot));

  // 24 predicted blocks in block order for every inter or copy-concealed macroblock
  a_pred_count :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      seq_out_done |-> mb_pred_blocks == (out_predicted ? BLK_COUNT_W'(NUM_PIX_BLKS) : '0));
  a_mot_bound :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      mot_ahead <= MOT_COUNT_W'(MOT_DEPTH));

  if (INTER_EN) begin : g_inter
    a_pred_order :
    assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
        interp_ipred_pred_valid |-> interp_ipred_pred.blk == pred_next_blk);

    // one motion record for every macroblock record
    a_mot_per_mb :
    assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
        ipred_dbf_mb_valid |-> mot_ahead != '0);
  end else begin : g_tied
    a_inter_off :
    assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
        !ipred_interp_pred_ready && !ipred_mvp_mot_ready
        && (!ipred_dbf_mb_valid || ipred_dbf_mb.motion == '0));
  end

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
      ipred_nbr_unf_wr_valid |-> ipred_nbr_unf_wr.reserved == '0 && ipred_nbr_unf_wr.kind_prev == MB_I4X4);

  // mbaff macroblocks come in pairs, top then bottom, with one column and field flag
  logic mb_take;
  logic pair_open;
  logic [MB_X_W-1:0] pair_x;
  logic pair_field;

  assign mb_take = itq_ipred_mb_valid && ipred_itq_mb_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_open <= 1'b0;
    end else if (cmd_eng_clear) begin
      pair_open <= 1'b0;
    end else if (mb_take && cfg_mbaff) begin
      pair_open <= !pair_open;
    end
  end

  always_ff @(posedge clk) begin
    if (mb_take) begin
      pair_x <= itq_ipred_mb.info.mb_x;
      pair_field <= itq_ipred_mb.info.field;
    end
  end

  a_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      mb_take && cfg_mbaff |-> itq_ipred_mb.info.bottom == pair_open);
  a_pair_same :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      mb_take && cfg_mbaff && pair_open |-> itq_ipred_mb.info.mb_x == pair_x
      && itq_ipred_mb.info.field == pair_field);


endmodule

bind hv_ipred hv_ipred_chk #(
    .INTER_EN (INTER_EN),
    .MOT_DEPTH(MOT_DEPTH)
) u_hv_ipred_chk (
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
    .interp_ipred_pred_valid(interp_ipred_pred_valid),
    .ipred_interp_pred_ready(ipred_interp_pred_ready),
    .interp_ipred_pred(interp_ipred_pred),
    .mvp_ipred_mot_valid(mvp_ipred_mot_valid),
    .ipred_mvp_mot_ready(ipred_mvp_mot_ready),
    .mvp_ipred_mot(mvp_ipred_mot),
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
    .pix_in_ready(pix_in_ready),
    .cfg_conceal_copy(cfg_conceal_copy),
    .cfg_mbaff(cfg_mbaff),
    .seq_out_done(seq_out_done),
    .seq_out_kind(seq_out_info.kind)
);
/* verilator lint_on SYNCASYNCNET */
