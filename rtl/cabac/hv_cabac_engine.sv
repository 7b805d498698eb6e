module hv_cabac_engine
  import hv_cabac_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  bin_req_t  [1:0] next_req,
    output logic            step,
    output logic            bin_valid,
    output logic            bin,
    output logic      [7:0] raw,
    output bin_kind_e       cur_kind,

    output logic       [      1:0][CTX_W-1:0] ctx_rd_idx,
    input  ctx_state_t [      1:0]            ctx_rd_state,
    output logic                              ctx_wr_valid,
    output logic       [CTX_W-1:0]            ctx_wr_idx,
    output ctx_state_t                        ctx_wr_state,

    input  logic              bits_ready,
    input  logic [HEAD_W-1:0] bits_head,
    input  logic [       2:0] bits_pos,
    output logic              bits_used_valid,
    output logic [USED_W-1:0] bits_used
);

  typedef struct packed {
    bin_kind_e        kind;
    logic [CTX_W-1:0] ctx_idx;
    ctx_info_t        info;
  } cur_t;

  cur_t cur;
  logic [RANGE_W-1:0] range;
  logic [RANGE_W-1:0] offset;

  assign cur_kind = cur.kind;
  assign step = (cur.kind == BIN_NONE) || bits_ready;

  // decision, range minus rLPS and the offset compare for all four quarters
  logic [3:0][RANGE_W-1:0] range_mps;
  logic [3:0][RANGE_W:0] offset_diff;
  logic [1:0] quarter;
  logic lps;
  logic [RANGE_W-1:0] mps_range;
  logic [RANGE_W-1:0] lps_diff;
  logic [7:0] lps_range;
  logic [2:0] lps_shift;

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      range_mps[q]   = range - RANGE_W'(cur.info.range_lps[q]);
      offset_diff[q] = {1'b0, offset} - {1'b0, range_mps[q]};
    end
  end

  assign quarter = range[7:6];
  assign lps = !offset_diff[quarter][RANGE_W];
  assign mps_range = range_mps[quarter];
  assign lps_diff = offset_diff[quarter][RANGE_W-1:0];
  assign lps_range = cur.info.range_lps[quarter];
  assign lps_shift = cur.info.lps_shift[quarter];

  // bypass and terminate
  logic [RANGE_W:0] bypass_offset;
  logic [RANGE_W:0] bypass_diff;
  logic [RANGE_W-1:0] term_range;
  logic term_one;

  assign bypass_offset = {offset, bits_head[HEAD_W-1]};
  assign bypass_diff = bypass_offset - {1'b0, range};
  assign term_range = range - RANGE_W'(2);
  assign term_one = (offset >= term_range);

  // alignment before PCM samples and before the slice data
  logic [2:0] align_bits;
  logic [7:0] align_mask;
  assign align_bits = 3'd0 - bits_pos;
  assign align_mask = ~(8'hff >> align_bits);

  // result of this cycle
  logic decode;
  logic [RANGE_W-1:0] range_next;
  logic [RANGE_W-1:0] offset_next;
  logic [RANGE_W-1:0] lps_offset;

  assign decode = (cur.kind != BIN_NONE) && bits_ready;
  assign lps_offset = RANGE_W'({lps_diff, bits_head} >> (HEAD_W - 32'(lps_shift)));

  always_comb begin
    bin = 1'b0;
    raw = bits_head[HEAD_W-1-:8];
    range_next = range;
    offset_next = offset;
    bits_used = '0;
    unique case (cur.kind)
      BIN_DECISION: begin
        bin = cur.info.ctx.mps ^ lps;
        if (lps) begin
          range_next  = RANGE_W'({1'b0, lps_range} << lps_shift);
          offset_next = lps_offset;
          bits_used   = USED_W'(lps_shift);
        end else if (!mps_range[RANGE_W-1]) begin
          range_next  = {mps_range[RANGE_W-2:0], 1'b0};
          offset_next = {offset[RANGE_W-2:0], bits_head[HEAD_W-1]};
          bits_used   = USED_W'(1);
        end else begin
          range_next = mps_range;
        end
      end
      BIN_BYPASS: begin
        bin = !bypass_diff[RANGE_W];
        offset_next = bin ? bypass_diff[RANGE_W-1:0] : bypass_offset[RANGE_W-1:0];
        bits_used = USED_W'(1);
      end
      BIN_TERMINATE: begin
        bin = term_one;
        if (!term_one) begin
          if (!term_range[RANGE_W-1]) begin
            range_next  = {term_range[RANGE_W-2:0], 1'b0};
            offset_next = {offset[RANGE_W-2:0], bits_head[HEAD_W-1]};
            bits_used   = USED_W'(1);
          end else begin
            range_next = term_range;
          end
        end
      end
      BIN_INIT: begin
        range_next  = RANGE_W'(510);
        offset_next = bits_head[HEAD_W-1-:RANGE_W];
        bits_used   = USED_W'(RANGE_W);
      end
      BIN_ALIGN: begin
        bin = (bits_head[HEAD_W-1-:8] & align_mask) != '0;
        bits_used = USED_W'(align_bits);
      end
      BIN_ALIGN_ONES: begin
        bin = (bits_head[HEAD_W-1-:8] & align_mask) != align_mask;
        bits_used = USED_W'(align_bits);
      end
      BIN_RAW8: begin
        bits_used = USED_W'(8);
      end
      default: begin
      end
    endcase
  end

  assign bin_valid = decode;
  assign bits_used_valid = decode;

  // context written back after a decision
  assign ctx_wr_valid = decode && (cur.kind == BIN_DECISION);
  assign ctx_wr_idx = cur.ctx_idx;
  assign ctx_wr_state = lps ? cur.info.after_lps : cur.info.after_mps;

  // both candidates of the next bin, the one naming the context just decoded is forwarded
  ctx_info_t fwd_mps;
  ctx_info_t fwd_lps;
  ctx_info_t [1:0] cand;
  logic [1:0] cand_same;

  assign fwd_mps = ctx_lookup(cur.info.after_mps);
  assign fwd_lps = ctx_lookup(cur.info.after_lps);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      ctx_rd_idx[b] = next_req[b].ctx;
      cand_same[b] = ctx_wr_valid && (next_req[b].ctx == cur.ctx_idx);
      cand[b] = ctx_lookup(ctx_rd_state[b]);
      if (cand_same[b]) begin
        cand[b] = lps ? fwd_lps : fwd_mps;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur <= '0;
      range <= RANGE_W'(510);
      offset <= '0;
    end else if (clear) begin
      cur <= '0;
      range <= RANGE_W'(510);
      offset <= '0;
    end else if (step) begin
      cur.kind <= next_req[bin].kind;
      cur.ctx_idx <= next_req[bin].ctx;
      cur.info <= cand[bin];
      range <= range_next;
      offset <= offset_next;
    end
  end

endmodule
