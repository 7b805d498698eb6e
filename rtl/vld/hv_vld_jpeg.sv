module hv_vld_jpeg
  import hv_pkg::*;
  import hv_vld_jpeg_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          cmd_tbl_wr_valid,
    input  tbl_wr_t                       cmd_tbl_wr,
    output logic                          tbl_busy,
    input  logic                          cmd_valid,
    output logic                          cmd_ready,
    input  jpeg_blk_cmd_t                 cmd,
    input  logic                          peek_valid,
    input  logic          [   PEEK_W-1:0] peek_bits,
    input  logic                          peek_past_end,
    output logic                          consume_valid,
    output logic          [CONSUME_W-1:0] consume_bits,
    output logic                          blk_valid,
    input  logic                          blk_ready,
    output jpeg_blk_t                     blk,
    output logic                          idle
);

  localparam int unsigned CHAIN_SIZES = DC_SIZE_MAX + 1;
  localparam int unsigned AFTER_W = CHAIN_SIZES + CODE_LEN_MAX - 1;

  typedef enum logic [1:0] {
    ST_WAIT = 2'd0,
    ST_LEN  = 2'd1,
    ST_SYM  = 2'd2
  } state_e;

  // tables
  logic          [JPEG_TABLES-1:0][CODE_LEN_MAX-1:0]                   code_valid;
  logic          [JPEG_TABLES-1:0][CODE_LEN_MAX-1:0][CODE_LEN_MAX-1:0] max_code;
  logic          [JPEG_TABLES-1:0][CODE_LEN_MAX-1:0][   SYM_IDX_W-1:0] index_base;
  logic          [            1:0][JPEG_DC_SYMS-1:0][       SYM_W-1:0] dc_sym;
  logic                                                                ac_rd_en;
  logic          [  SYM_IDX_W-1:0]                                     ac_rd_index;
  logic          [      SYM_W-1:0]                                     ac_rd_sym;

  // command queue of one
  logic                                                                next_valid;
  jpeg_blk_cmd_t                                                       next_cmd;

  // symbol loop
  state_e                                                              state;
  logic          [     COMP_W-1:0]                                     cur_component;
  logic                                                                cur_dc_table;
  logic                                                                cur_ac_table;
  logic                                                                is_dc;
  logic          [   ZZ_IDX_W-1:0]                                     zz_index;
  logic          [ CODE_LEN_W-1:0]                                     code_len;
  logic          [     SIZE_W-1:0]                                     dc_index;
  logic                                                                block_start;
  logic                                                                acc_pending;

  // write stage
  logic                                                                out_free;
  logic                                                                out_load;
  logic                                                                wr_valid;
  logic                                                                wr_last;
  logic                                                                wr_coef;
  logic                                                                wr_dc;
  logic          [      POS_W-1:0]                                     wr_pos;
  logic signed   [     COEF_W-1:0]                                     wr_value;
  logic                                                                wr_code_error;
  logic                                                                wr_index_error;

  // accumulator and output
  logic          [  BLK_COEFS-1:0][      COEF_W-1:0]                   acc;
  logic          [  BLK_COEFS-1:0]                                     acc_mask;
  logic                                                                acc_full;
  logic          [     COMP_W-1:0]                                     acc_component;
  logic          [ BLK_KIND_W-1:0]                                     acc_kind;
  logic                                                                acc_code_error;
  logic                                                                acc_index_error;
  logic                                                                acc_past_end;
  logic                                                                halted;
  logic                                                                wr_error;
  logic          [ JPEG_COMPS-1:0][      COEF_W-1:0]                   dc_pred;

  hv_vld_jpeg_tbl u_tbl (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_tbl_wr_valid(cmd_tbl_wr_valid),
      .cmd_tbl_wr(cmd_tbl_wr),
      .busy(tbl_busy),
      .code_valid(code_valid),
      .max_code(max_code),
      .index_base(index_base),
      .dc_sym(dc_sym),
      .ac_rd_en(ac_rd_en),
      .ac_rd_table(cur_ac_table),
      .ac_rd_index(ac_rd_index),
      .ac_rd_sym(ac_rd_sym)
  );

  // active table, from registers only
  logic [JPEG_TABLE_W-1:0] active_table;
  logic [CODE_LEN_MAX-1:0] active_valid;
  logic [CODE_LEN_MAX-1:0][CODE_LEN_MAX-1:0] active_max;
  logic [CODE_LEN_MAX-1:0][SYM_IDX_W-1:0] active_base;

  assign active_table = is_dc ? {1'b0, cur_dc_table} : {1'b1, cur_ac_table};
  assign active_valid = code_valid[active_table];
  assign active_max   = max_code[active_table];
  assign active_base  = index_base[active_table];

  // code length, all sixteen lengths compared at once
  logic [CODE_LEN_MAX-1:0] len_hit;
  logic [CODE_LEN_MAX-1:0][SYM_IDX_W-1:0] len_index;
  logic [CODE_LEN_MAX-1:0] len_first;
  logic [CODE_LEN_W-1:0] found_len;
  logic [SYM_IDX_W-1:0] found_index;
  logic found;

  for (genvar len = 1; len <= CODE_LEN_MAX; len++) begin : g_len
    logic [len-1:0] code;
    assign code = peek_bits[PEEK_W-1-:len];
    assign len_hit[len-1] = active_valid[len-1] && (code <= active_max[len-1][len-1:0]);
    assign len_index[len-1] = SYM_IDX_W'(code) + active_base[len-1];
  end

  assign len_first = len_hit & ~(len_hit - 1'b1);
  assign found = (len_hit != '0);

  always_comb begin
    found_len   = '0;
    found_index = '0;
    for (int len = 0; len < CODE_LEN_MAX; len++) begin
      if (len_first[len]) begin
        found_len   = found_len | CODE_LEN_W'(len + 1);
        found_index = found_index | len_index[len];
      end
    end
  end

  // dc tables hold sixteen symbols
  logic len_ok;

  assign len_ok = found && (!is_dc || (found_index < SYM_IDX_W'(JPEG_DC_SYMS)));

  // symbol and magnitude
  logic [SYM_W-1:0] symbol;
  logic [SIZE_W-1:0] size;
  logic [SIZE_W-1:0] run;
  logic size_ok;
  logic [CONSUME_W-1:0] total_len;
  logic [PEEK_W-1:0] magnitude;
  logic signed [COEF_W-1:0] value;
  logic [ZZ_IDX_W-1:0] coef_index;
  logic is_eob;
  logic is_zrl;

  assign symbol = is_dc ? dc_sym[cur_dc_table][dc_index] : ac_rd_sym;
  assign size = symbol[SIZE_W-1:0];
  assign run = is_dc ? '0 : symbol[SYM_W-1:SIZE_W];
  assign size_ok = is_dc ? (symbol <= SYM_W'(DC_SIZE_MAX)) : (size <= SIZE_W'(AC_SIZE_MAX));
  assign total_len = CONSUME_W'(code_len) + CONSUME_W'(size);
  assign is_eob = !is_dc && (size == '0) && (run != SIZE_W'(RUN_ZRL));
  assign is_zrl = !is_dc && (size == '0) && (run == SIZE_W'(RUN_ZRL));
  assign coef_index = zz_index + ZZ_IDX_W'(run);

  // the magnitude bits follow the code, so they end total_len bits into the peek
  always_comb begin
    logic [PEEK_W-1:0] shifted;
    logic [PEEK_W-1:0] size_mask;
    shifted   = peek_bits >> (PEEK_W'(PEEK_W) - PEEK_W'(total_len));
    size_mask = (PEEK_W'(1) << size) - 1'b1;
    magnitude = shifted & size_mask;
    if (size == '0) begin
      value = '0;
    end else if (magnitude[5'(size)-1'b1]) begin
      value = COEF_W'(magnitude);
    end else begin
      value = COEF_W'(magnitude) - COEF_W'(size_mask);
    end
  end

  // the count comes from registers and the symbol store, only its valid waits for the peek.
  // Nothing is taken once the view is past the end of the data, so a later marker search can
  // still start at the marker that ended it.
  assign consume_valid = (state == ST_SYM) && peek_valid && size_ok && !peek_past_end;
  assign consume_bits  = total_len;

  // the next ac code, decoded behind the current symbol for every magnitude size at once
  logic [JPEG_TABLE_W-1:0] chain_table;
  logic [CODE_LEN_MAX-1:0] chain_valid;
  logic [CODE_LEN_MAX-1:0][CODE_LEN_MAX-1:0] chain_max;
  logic [CODE_LEN_MAX-1:0][SYM_IDX_W-1:0] chain_base;
  logic [AFTER_W-1:0] after_code;
  logic [CHAIN_SIZES-1:0] chain_found_size;
  logic [CHAIN_SIZES-1:0][CODE_LEN_W-1:0] chain_len_size;
  logic [CHAIN_SIZES-1:0][SYM_IDX_W-1:0] chain_index_size;
  logic chain_found;
  logic [CODE_LEN_W-1:0] chain_len;
  logic [SYM_IDX_W-1:0] chain_index;

  assign chain_table = {1'b1, cur_ac_table};
  assign chain_valid = code_valid[chain_table];
  assign chain_max   = max_code[chain_table];
  assign chain_base  = index_base[chain_table];
  assign after_code  = AFTER_W'((peek_bits << code_len) >> (PEEK_W - AFTER_W));

  for (genvar sz = 0; sz < CHAIN_SIZES; sz++) begin : g_chain
    logic [CODE_LEN_MAX-1:0] window;
    logic [CODE_LEN_MAX-1:0] hit;
    logic [CODE_LEN_MAX-1:0] first;
    logic [CODE_LEN_MAX-1:0] known;
    logic [CODE_LEN_MAX-1:0][SYM_IDX_W-1:0] index;

    assign window = after_code[AFTER_W-1-sz-:CODE_LEN_MAX];

    for (genvar len = 1; len <= CODE_LEN_MAX; len++) begin : g_len
      logic [len-1:0] code;
      assign code = window[CODE_LEN_MAX-1-:len];
      assign hit[len-1] = chain_valid[len-1] && (code <= chain_max[len-1][len-1:0]);
      assign index[len-1] = SYM_IDX_W'(code) + chain_base[len-1];
      assign known[len-1] = (CONSUME_W'(code_len) + CONSUME_W'(sz + len) <= CONSUME_W'(PEEK_W));
    end

    // a hit beyond the known bits leaves the code to a length cycle
    assign first = hit & ~(hit - 1'b1);
    assign chain_found_size[sz] = ((first & known) != '0);

    always_comb begin
      chain_len_size[sz]   = '0;
      chain_index_size[sz] = '0;
      for (int len = 0; len < CODE_LEN_MAX; len++) begin
        if (first[len]) begin
          chain_len_size[sz]   = chain_len_size[sz] | CODE_LEN_W'(len + 1);
          chain_index_size[sz] = chain_index_size[sz] | index[len];
        end
      end
    end
  end

  always_comb begin
    chain_found = 1'b0;
    chain_len   = '0;
    chain_index = '0;
    for (int sz = 0; sz < CHAIN_SIZES; sz++) begin
      if (size == SIZE_W'(sz)) begin
        chain_found = chain_found_size[sz];
        chain_len   = chain_len_size[sz];
        chain_index = chain_index_size[sz];
      end
    end
  end

  logic sym_index_error;
  logic sym_last;
  logic sym_chain;

  assign sym_index_error = is_zrl ? (zz_index > ZZ_IDX_W'(BLK_COEFS - 1 - 16)) :
      (!is_dc && !is_eob && (coef_index > ZZ_IDX_W'(BLK_COEFS - 1)));
  assign sym_last = !size_ok || sym_index_error || is_eob ||
      (!is_dc && !is_zrl && (coef_index == ZZ_IDX_W'(BLK_COEFS - 1)));

  assign sym_chain = (state == ST_SYM) && peek_valid && !sym_last && chain_found;

  assign ac_rd_en = ((state == ST_LEN) && peek_valid && !is_dc) || sym_chain;
  assign ac_rd_index = (state == ST_LEN) ? found_index : chain_index;

  // after a block with an error no block starts until a clear, so the offset stays at the error
  assign wr_error = wr_valid && (wr_code_error || wr_index_error || peek_past_end);
  assign block_start = (state == ST_WAIT) && next_valid && !tbl_busy && !acc_pending && !halted &&
      !wr_error;
  // a block may start while the last one moves to the output register
  assign acc_pending = (wr_valid && wr_last && !out_free) || acc_full;

  // command queue, closed in reset and in the first cycle after it
  logic running;

  assign cmd_ready = running && !next_valid && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      next_valid <= 1'b0;
      next_cmd <= '0;
    end else begin
      running <= 1'b1;
      if (clear) begin
        next_valid <= 1'b0;
      end else if (cmd_valid && cmd_ready) begin
        next_valid <= 1'b1;
        next_cmd   <= cmd;
      end else if (block_start) begin
        next_valid <= 1'b0;
      end
    end
  end

  // symbol loop, a length cycle and a symbol cycle per symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_WAIT;
      cur_component <= '0;
      cur_dc_table <= 1'b0;
      cur_ac_table <= 1'b0;
      is_dc <= 1'b0;
      zz_index <= '0;
      code_len <= '0;
      dc_index <= '0;
      wr_valid <= 1'b0;
      wr_last <= 1'b0;
      wr_coef <= 1'b0;
      wr_dc <= 1'b0;
      wr_pos <= '0;
      wr_value <= '0;
      wr_code_error <= 1'b0;
      wr_index_error <= 1'b0;
    end else begin
      wr_valid <= 1'b0;
      wr_last <= 1'b0;
      wr_coef <= 1'b0;
      wr_dc <= 1'b0;
      wr_code_error <= 1'b0;
      wr_index_error <= 1'b0;
      if (clear) begin
        state <= ST_WAIT;
      end else begin
        unique case (state)
          ST_WAIT: begin
            if (block_start) begin
              state <= ST_LEN;
              cur_component <= next_cmd.component;
              cur_dc_table <= next_cmd.dc_table;
              cur_ac_table <= next_cmd.ac_table;
              is_dc <= 1'b1;
              zz_index <= ZZ_IDX_W'(1);
            end
          end
          ST_LEN: begin
            if (peek_valid) begin
              code_len <= found_len;
              dc_index <= found_index[SIZE_W-1:0];
              if (len_ok) begin
                state <= ST_SYM;
              end else begin
                state <= ST_WAIT;
                wr_valid <= 1'b1;
                wr_last <= 1'b1;
                wr_code_error <= 1'b1;
              end
            end
          end
          ST_SYM: begin
            if (peek_valid && peek_past_end) begin
              state <= ST_WAIT;
              wr_valid <= 1'b1;
              wr_last <= 1'b1;
            end else if (peek_valid) begin
              wr_valid <= 1'b1;
              wr_last <= sym_last;
              wr_code_error <= !size_ok;
              wr_index_error <= size_ok && sym_index_error;
              wr_coef <= size_ok && !sym_index_error && !is_eob && !is_zrl;
              wr_dc <= is_dc;
              wr_pos <= is_dc ? '0 : zigzag_pos(coef_index[POS_W-1:0]);
              wr_value <= value;
              is_dc <= 1'b0;
              if (!is_dc) zz_index <= is_zrl ? zz_index + ZZ_IDX_W'(16) : coef_index + 1'b1;
              code_len <= chain_len;
              if (sym_last) state <= ST_WAIT;
              else if (!chain_found) state <= ST_LEN;
            end
          end
          default: state <= ST_WAIT;
        endcase
      end
    end
  end

  // write stage, dc prediction and accumulator
  logic signed [COEF_W-1:0] dc_sum;
  logic signed [COEF_W-1:0] wr_level;
  logic [BLK_COEFS-1:0] wr_hit;

  assign dc_sum   = dc_pred[cur_component] + wr_value;
  assign wr_level = wr_dc ? dc_sum : wr_value;
  assign wr_hit   = (wr_valid && wr_coef) ? (BLK_COEFS'(1) << wr_pos) : '0;
  assign out_free = !blk_valid || blk_ready;
  assign out_load = out_free && ((wr_valid && wr_last) || acc_full);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_pred <= '0;
    end else if (block_start && next_cmd.pred_reset) begin
      dc_pred <= '0;
    end else if (wr_valid && wr_coef && wr_dc) begin
      dc_pred[cur_component] <= dc_sum;
    end
  end

  always_ff @(posedge clk) begin
    for (int pos = 0; pos < BLK_COEFS; pos++) begin
      if (wr_hit[pos]) acc[pos] <= wr_level;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_mask <= '0;
      acc_full <= 1'b0;
      acc_component <= '0;
      acc_kind <= '0;
      acc_code_error <= 1'b0;
      acc_index_error <= 1'b0;
      acc_past_end <= 1'b0;
      halted <= 1'b0;
      blk_valid <= 1'b0;
      blk <= '0;
    end else if (clear) begin
      acc_mask <= '0;
      acc_full <= 1'b0;
      halted <= 1'b0;
      blk_valid <= 1'b0;
    end else begin
      if (wr_error) halted <= 1'b1;

      if (block_start) begin
        acc_component <= next_cmd.component;
        acc_kind <= next_cmd.kind;
        acc_code_error <= 1'b0;
        acc_index_error <= 1'b0;
        acc_past_end <= 1'b0;
      end else if (wr_valid) begin
        acc_code_error  <= acc_code_error || wr_code_error;
        acc_index_error <= acc_index_error || wr_index_error;
        acc_past_end    <= acc_past_end || peek_past_end;
      end

      if (out_load) begin
        acc_mask <= '0;
        acc_full <= 1'b0;
      end else begin
        acc_mask <= acc_mask | wr_hit;
        if (wr_valid && wr_last) acc_full <= 1'b1;
      end

      if (out_load) begin
        blk_valid <= 1'b1;
        blk.component <= acc_component;
        blk.kind <= acc_kind;
        blk.code_error <= acc_code_error || (wr_valid && wr_code_error);
        blk.index_error <= acc_index_error || (wr_valid && wr_index_error);
        blk.past_end <= acc_past_end || (wr_valid && peek_past_end);
        for (int pos = 0; pos < BLK_COEFS; pos++) begin
          blk.levels[pos] <= wr_hit[pos] ? wr_level : (acc_mask[pos] ? acc[pos] : '0);
        end
      end else if (blk_ready) begin
        blk_valid <= 1'b0;
      end
    end
  end

  assign idle = (state == ST_WAIT) && !next_valid && !wr_valid && !acc_full && !blk_valid;

endmodule
