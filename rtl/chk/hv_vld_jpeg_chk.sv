// assertions sample the reset synchronously through disable iff, which is harmless
/* verilator lint_off SYNCASYNCNET */
module hv_vld_jpeg_chk
  import hv_pkg::*;
  import hv_vld_jpeg_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          clear,
    input logic                          huff_wr,
    input logic                          tbl_busy,
    input logic                          cmd_valid,
    input logic                          cmd_ready,
    input jpeg_blk_cmd_t                 cmd,
    input logic                          peek_valid,
    input logic          [   PEEK_W-1:0] peek_bits,
    input logic                          peek_past_end,
    input logic                          consume_valid,
    input logic          [CONSUME_W-1:0] consume_bits,
    input logic                          blk_valid,
    input logic                          blk_ready,
    input jpeg_blk_t                     blk,
    input logic                          idle,
    input logic          [          1:0] state,
    input logic          [ ZZ_IDX_W-1:0] zz_index,
    input logic                          wr_valid,
    input logic                          acc_full,
    input logic          [BLK_COEFS-1:0] acc_mask,
    input logic                          block_start,
    input logic                          halted,
    input logic                          out_load
);

  localparam logic [1:0] ST_WAIT = 2'd0;
  localparam logic [1:0] ST_LEN = 2'd1;
  localparam logic [1:0] ST_SYM = 2'd2;
  localparam int unsigned CONSUME_MAX = CODE_LEN_MAX + DC_SIZE_MAX;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // handshakes
  a_cmd_hold :
  assert property (cmd_valid && !cmd_ready && !clear |=> cmd_valid && $stable(cmd));
  a_blk_hold :
  assert property (blk_valid && !blk_ready && !clear |=> blk_valid && $stable(blk));
  a_peek_hold :
  assert property (state == ST_LEN && peek_valid |=> state != ST_SYM || (peek_valid && $stable(
      peek_bits
  )));

  // consume
  a_consume_peek :
  assert property (consume_valid |-> peek_valid);
  a_consume_in_data :
  assert property (consume_valid |-> !peek_past_end);
  a_consume_range :
  assert property (consume_valid |-> (consume_bits != '0) &&
                   (consume_bits <= CONSUME_W'(CONSUME_MAX)));
  a_consume_state :
  assert property (consume_valid |-> state == ST_SYM);

  // tables stay still while a block is decoded
  a_tbl_quiet :
  assert property (huff_wr |-> state == ST_WAIT);
  a_built_first :
  assert property (state != ST_WAIT |-> !tbl_busy);

  // symbol loop
  a_state_legal :
  assert property (state != 2'd3);
  a_index_range :
  assert property (state == ST_LEN |-> (zz_index >= ZZ_IDX_W'(1)) &&
                   (zz_index <= ZZ_IDX_W'(BLK_COEFS - 1)));
  a_sym_waits :
  assert property (state == ST_SYM && !peek_valid && !clear |=> state == ST_SYM && !wr_valid);

  // a clear empties the unit, and nothing starts behind an error until then
  a_clear_empties :
  assert property (clear |=> state == ST_WAIT && !wr_valid && !acc_full && !blk_valid);
  a_halt_holds :
  assert property (halted |-> !block_start);

  // accumulator
  a_full_no_write :
  assert property (acc_full |-> !wr_valid && state == ST_WAIT);
  a_start_empty :
  assert property (block_start |-> !acc_full && ((acc_mask == '0) || out_load));
  a_idle_quiet :
  assert property (idle |-> !blk_valid && !acc_full && !wr_valid && state == ST_WAIT);

endmodule

bind hv_vld_jpeg hv_vld_jpeg_chk u_hv_vld_jpeg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .huff_wr(u_tbl.huff_wr),
    .tbl_busy(tbl_busy),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd(cmd),
    .peek_valid(peek_valid),
    .peek_bits(peek_bits),
    .peek_past_end(peek_past_end),
    .consume_valid(consume_valid),
    .consume_bits(consume_bits),
    .blk_valid(blk_valid),
    .blk_ready(blk_ready),
    .blk(blk),
    .idle(idle),
    .state(state),
    .zz_index(zz_index),
    .wr_valid(wr_valid),
    .acc_full(acc_full),
    .acc_mask(acc_mask),
    .block_start(block_start),
    .halted(halted),
    .out_load(out_load)
);
/* verilator lint_on SYNCASYNCNET */
