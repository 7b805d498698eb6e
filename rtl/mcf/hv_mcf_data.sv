module hv_mcf_data
  import hv_pkg::*;
  import hv_mcf_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        flush,
    input  logic                                        slot_alloc,
    input  row_cmd_t                                    slot_cmd,
    output logic                                        slot_free,
    output logic     [  CMD_SEQ_W-1:0]                  slot_seq,
    output logic     [  CMD_SEQ_W-1:0]                  done_seq,
    input  logic                                        step_take,
    /* verilator lint_off UNUSEDSIGNAL */
    input  step_t                                       step,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [ FILL_PTR_W-1:0]                  fill_ticket,
    input  logic     [ FILL_PTR_W-1:0]                  fill_done,
    input  logic                                        err_wr_en,
    input  logic     [     BANK_W-1:0]                  err_wr_bank,
    input  logic     [BANK_ADDR_W-1:0]                  err_wr_addr,
    input  logic                                        err_wr_data,
    output logic     [  NUM_BANKS-1:0]                  ram_rd_en,
    output logic     [  NUM_BANKS-1:0][BANK_ADDR_W-1:0] ram_rd_addr,
    input  logic     [  NUM_BANKS-1:0][     DATA_W-1:0] ram_rd_data,
    output logic                                        mcf_interp_row_valid,
    input  logic                                        interp_mcf_row_ready,
    output ref_row_t                                    mcf_interp_row,
    output logic                                        busy
);

  localparam int unsigned SLOT_INDEX_W = CMD_SEQ_W - 1;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // command slots
  row_cmd_t                  cmds      [CMD_DEPTH];
  logic     [     WAY_W-1:0] ways      [CMD_DEPTH] [MAX_COLS][MAX_MB_ROWS][LINES_PER_MB];
  logic     [FILL_PTR_W-1:0] tickets   [CMD_DEPTH];
  logic     [ CMD_DEPTH-1:0] looked_up;
  logic     [ CMD_SEQ_W-1:0] wr_ptr;
  logic     [ CMD_SEQ_W-1:0] rd_ptr;

  assign slot_free = (CMD_SEQ_W'(wr_ptr - rd_ptr) != CMD_SEQ_W'(CMD_DEPTH));
  assign slot_seq  = wr_ptr;

  always_ff @(posedge clk) begin
    if (slot_alloc && !flush) begin
      cmds[SLOT_INDEX_W'(wr_ptr)] <= slot_cmd;
    end
    if (step_take && step.used) begin
      ways[SLOT_INDEX_W'(step.seq)][step.col][step.m_off][step.k] <= step.way;
    end
    if (step_take && step.last_in_cmd) begin
      tickets[SLOT_INDEX_W'(step.seq)] <= fill_ticket;
    end
  end

  // row issue
  logic        [SLOT_INDEX_W-1:0]                head;
  logic                                          head_ready;
  logic                                          issue;
  logic        [             4:0]                row_count;
  logic                                          row_last;
  logic signed [   REF_COORD_W:0]                row_y;
  logic        [ OUT_COUNT_W-1:0]                out_count;
  logic                                          out_push;
  // credits keep the queue from filling, so its ready is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                          out_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  ref_row_t                                      out_row;

  logic                                          issue_valid;
  logic        [SLOT_INDEX_W-1:0]                issue_slot;
  logic        [   PIX_DIM_W-1:0]                issue_y;
  logic                                          issue_last;

  logic                                          read_valid;
  logic                                          read_last;
  logic                                          read_error;
  logic        [      BANK_W-1:0]                read_c0_bank;
  logic        [   ROW_BYTES-1:0][WIN_IDX_W-1:0] read_index;
  logic        [   ROW_BYTES-1:0]                read_zero;

  assign head = SLOT_INDEX_W'(rd_ptr);
  assign head_ready = (rd_ptr != wr_ptr) && looked_up[head] &&
      !(fill_done - tickets[head] >= FILL_PTR_W'(1 << (FILL_PTR_W - 1)));
  assign issue = head_ready && (32'(out_count) + 32'(issue_valid) + 32'(read_valid) < OUT_DEPTH);
  assign row_last = (row_count + 1'b1 >= cmds[head].height);
  assign row_y = (REF_COORD_W + 1)'(cmds[head].y) + (REF_COORD_W + 1)'(row_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      done_seq <= '0;
      looked_up <= '0;
      row_count <= '0;
      issue_valid <= 1'b0;
    end else begin
      done_seq <= rd_ptr;
      if (flush) begin
        rd_ptr <= wr_ptr;
        looked_up <= '0;
        row_count <= '0;
        issue_valid <= 1'b0;
      end else begin
        issue_valid <= issue;
        if (slot_alloc) wr_ptr <= wr_ptr + 1'b1;
        if (step_take && step.last_in_cmd) looked_up[SLOT_INDEX_W'(step.seq)] <= 1'b1;
        if (issue) begin
          row_count <= row_last ? '0 : row_count + 1'b1;
          if (row_last) begin
            rd_ptr <= rd_ptr + 1'b1;
            looked_up[head] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      issue_slot <= head;
      issue_last <= row_last;
      issue_y <= (row_y < 0) ? '0 : (row_y > $signed(
          (REF_COORD_W + 1)'(cmds[head].y_max)
      )) ? cmds[head].y_max : PIX_DIM_W'(row_y);
    end
  end

  // storage row of the clamped row, and the line of each column
  /* verilator lint_off UNUSEDSIGNAL */
  row_cmd_t                 issue_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [   MB_Y_W-1:0] issue_m;
  logic     [          3:0] issue_slot_row;
  logic     [          1:0] issue_k;
  logic     [          1:0] issue_m_off;
  logic     [SET_ROW_W-1:0] issue_set_row;

  assign issue_cmd = cmds[issue_slot];

  always_comb begin
    if (issue_cmd.chroma) begin
      case (issue_cmd.map)
        MAP_FIELD: begin
          issue_m = MB_Y_W'(issue_y >> 2);
          issue_slot_row = {1'b0, issue_cmd.bottom, issue_y[1:0]};
        end
        MAP_SPLIT: begin
          issue_m = MB_Y_W'(issue_y >> 3);
          issue_slot_row = {1'b0, issue_y[0], issue_y[2:1]};
        end
        default: begin
          issue_m = MB_Y_W'(issue_y >> 3);
          issue_slot_row = {1'b0, issue_y[2:0]};
        end
      endcase
    end else begin
      case (issue_cmd.map)
        MAP_FIELD: begin
          issue_m = MB_Y_W'(issue_y >> 3);
          issue_slot_row = {issue_cmd.bottom, issue_y[2:0]};
        end
        MAP_SPLIT: begin
          issue_m = MB_Y_W'(issue_y >> 4);
          issue_slot_row = {issue_y[0], issue_y[3:1]};
        end
        default: begin
          issue_m = MB_Y_W'(issue_y >> 4);
          issue_slot_row = issue_y[3:0];
        end
      endcase
    end
    issue_k = issue_slot_row[3:2];
    issue_m_off = 2'(issue_m - issue_cmd.m0);
    issue_set_row = (issue_cmd.chroma ? {issue_m[2:0], issue_k[0]} : {issue_m[1:0], issue_k}) ^
        issue_cmd.hash;
  end

  // one read per bank, each bank holds one column of the window
  logic [NUM_BANKS-1:0] bank_error;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [1:0] col;
      col = 2'(b) - issue_cmd.c0_bank;
      ram_rd_en[b] = issue_valid && (col <= issue_cmd.ncol_m1);
      ram_rd_addr[b] = {
        issue_set_row, ways[issue_slot][col][issue_m_off][issue_k], issue_slot_row[1:0]
      };
    end
  end

  // row errors, one flag per stored row
  logic [BANK_DEPTH-1:0] errors[NUM_BANKS];

  always_ff @(posedge clk) begin
    if (err_wr_en) begin
      errors[err_wr_bank][err_wr_addr] <= err_wr_data;
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_error[b] = ram_rd_en[b] && errors[b][ram_rd_addr[b]];
    end
  end

  // sample positions inside the three-column window
  logic [ROW_BYTES-1:0][WIN_IDX_W-1:0] issue_index;
  logic [ROW_BYTES-1:0] issue_zero;

  always_comb begin
    for (int j = 0; j < ROW_BYTES; j++) begin
      logic [4:0] unit;
      logic signed [8:0] pos;
      logic [5:0] limit;
      logic [5:0] clamped;
      unit  = issue_cmd.chroma ? 5'(j >> 1) : 5'(j);
      limit = issue_cmd.chroma ? 6'(MAX_COLS * BEAT_BYTES / 2 - 1) : 6'(MAX_COLS * BEAT_BYTES - 1);
      if (issue_cmd.x_max < limit) limit = issue_cmd.x_max;
      pos = 9'(issue_cmd.x_pos) + 9'(unit);
      clamped = (pos < 0) ? '0 : (pos > $signed({3'b0, limit})) ? limit : 6'(pos);
      issue_index[j] = issue_cmd.chroma ? WIN_IDX_W'({clamped, j[0]}) : WIN_IDX_W'(clamped);
      issue_zero[j] = (unit >= issue_cmd.width);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= issue_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      read_last <= issue_last;
      read_error <= |bank_error;
      read_c0_bank <= issue_cmd.c0_bank;
      read_index <= issue_index;
      read_zero <= issue_zero;
    end
  end

  // gather the row from the banks read
  logic [WINDOW_BYTES-1:0][PIX_W-1:0] window;

  always_comb begin
    for (int c = 0; c < MAX_COLS; c++) begin
      window[c*BEAT_BYTES+:BEAT_BYTES] = ram_rd_data[BANK_W'(read_c0_bank+BANK_W'(c))];
    end
    for (int j = 0; j < ROW_BYTES; j++) begin
      out_row.pix[j] = read_zero[j] ? '0 : window[read_index[j]];
    end
    out_row.pix_below = '0;
    out_row.last  = read_last;
    out_row.error = read_error;
  end

  assign out_push = read_valid && !flush;

  hv_fifo #(
      .WIDTH($bits(ref_row_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .in_valid (out_push),
      .in_ready (out_fifo_ready),
      .in_data  (out_row),
      .out_valid(mcf_interp_row_valid),
      .out_ready(interp_mcf_row_ready),
      .out_data (mcf_interp_row),
      .count    (out_count)
  );

  assign busy = (wr_ptr != rd_ptr) || issue_valid || read_valid || (out_count != '0);

endmodule
