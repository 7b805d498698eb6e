module hv_vld_out
  import hv_pkg::*;
  import hv_vld_pkg::*;
#(
    localparam int unsigned BLK_W = 16 * COEF_W
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic       push_valid,
    output logic       push_ready,
    input  out_entry_t push_entry,

    output logic [1:0] bank_release,

    output logic                 rd_en,
    output logic                 rd_bank,
    output logic [BLK_IDX_W-1:0] rd_blk,
    input  logic [    BLK_W-1:0] rd_data,

    output logic      vld_itq_coef_valid,
    input  logic      itq_vld_coef_ready,
    output coef_blk_t vld_itq_coef,
    output logic      vld_itq_mb_valid,
    input  logic      itq_vld_mb_ready,
    output mb_syn_t   vld_itq_mb,

    output logic pic_done,
    output logic out_idle
);

  localparam int unsigned FIFO_DEPTH = 4;

  // macroblocks in decoding order
  logic head_valid;
  logic head_pop;
  out_entry_t head;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;

  hv_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_entries (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_entry),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (fifo_count)
  );

  // block order of the syntax: luma DC, luma, chroma DC, chroma AC
  function automatic logic [NUM_COEF_BLKS-1:0] syntax_order(input logic [NUM_COEF_BLKS-1:0] sent);
    return {sent[NUM_COEF_BLKS-1:BLK_CB_DC], sent[BLK_LUMA_DC-1:0], sent[BLK_LUMA_DC]};
  endfunction

  function automatic logic [BLK_IDX_W-1:0] syntax_blk(input logic [BLK_IDX_W-1:0] slot);
    if (slot == '0) begin
      return BLK_IDX_W'(BLK_LUMA_DC);
    end else if (slot <= BLK_IDX_W'(BLK_LUMA_DC)) begin
      return slot - 1'b1;
    end
    return slot;
  endfunction

  logic cur_valid;
  out_entry_t cur;
  logic [NUM_COEF_BLKS-1:0] remaining;
  logic [BLK_IDX_W-1:0] next_slot;
  logic coef_free;
  logic issue;
  logic record_ready;
  logic mb_take;

  always_comb begin
    next_slot = '0;
    for (int slot = NUM_COEF_BLKS - 1; slot >= 0; slot--) begin
      if (remaining[slot]) begin
        next_slot = BLK_IDX_W'(slot);
      end
    end
  end

  assign coef_free = !vld_itq_coef_valid || itq_vld_coef_ready;
  assign issue = cur_valid && (remaining != '0) && coef_free;
  assign head_pop = !cur_valid && head_valid;
  assign record_ready = cur_valid && (remaining == '0) && !vld_itq_coef_valid
      && (cur.info.last_in_pic || head_valid);
  assign mb_take = vld_itq_mb_valid && itq_vld_mb_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      remaining <= '0;
    end else if (clear) begin
      cur_valid <= 1'b0;
      remaining <= '0;
    end else if (head_pop) begin
      cur_valid <= 1'b1;
      remaining <= syntax_order(head.coef_sent);
    end else begin
      if (issue) begin
        remaining[next_slot] <= 1'b0;
      end
      if (mb_take) begin
        cur_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      cur <= head;
    end
  end

  // a bank is free once its last block has been read
  always_comb begin
    bank_release = '0;
    if (cur_valid && cur.has_bank && issue && ((remaining & ~(NUM_COEF_BLKS'(1) << next_slot)) == '0)) begin
      bank_release[cur.bank] = 1'b1;
    end
    if (head_pop && head.has_bank && head.coef_sent == '0) begin
      bank_release[head.bank] = 1'b1;
    end
  end

  // coefficient blocks
  assign rd_en   = issue;
  assign rd_bank = cur.bank;
  assign rd_blk  = syntax_blk(next_slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_itq_coef_valid <= 1'b0;
    end else if (clear) begin
      vld_itq_coef_valid <= 1'b0;
    end else if (coef_free) begin
      vld_itq_coef_valid <= issue;
    end
  end

  logic [BLK_IDX_W-1:0] coef_blk;

  always_ff @(posedge clk) begin
    if (issue) begin
      coef_blk <= rd_blk;
    end
  end

  assign vld_itq_coef = '{blk: coef_blk, coef: rd_data};

  // record, held until the next one shows whether the slot ends here
  assign vld_itq_mb_valid = record_ready;

  always_comb begin
    vld_itq_mb = '0;
    vld_itq_mb.info = cur.info;
    vld_itq_mb.info.last_in_slice = cur.info.last_in_pic || (head.info.slot != cur.info.slot);
    vld_itq_mb.coef_sent = cur.coef_sent;
    vld_itq_mb.inter = cur.inter;
  end

  assign pic_done = mb_take && cur.info.last_in_pic;
  assign out_idle = !cur_valid && !head_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_count;
  assign unused_count = ^fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
