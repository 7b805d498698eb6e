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
    output logic     [   NUM_RAMS-1:0]                  ram_rd_en,
    output logic     [   NUM_RAMS-1:0][BANK_ADDR_W-1:0] ram_rd_addr,
    input  logic     [   NUM_RAMS-1:0][     DATA_W-1:0] ram_rd_data,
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
    for (int l = 0; l < STEP_LINES; l++) begin
      if (step_take && step.line[l].used) begin
        ways[SLOT_INDEX_W'(step.seq)][step.col][step.line[l].m_off][step.line[l].k] <= step.line[l].way;
      end
    end
    if (step_take && step.last_in_cmd) begin
      tickets[SLOT_INDEX_W'(step.seq)] <= fill_ticket;
    end
  end

  // row issue
  // Narrow rectangles send rows y and y + 1 together. They sit in the two RAMs of a bank
  // unless the access and the storage differ in kind, where both fall in one RAM and are read
  // in two cycles.
  logic        [SLOT_INDEX_W-1:0]                head;
  logic                                          head_ready;
  logic                                          issue;
  logic        [             4:0]                row_count;
  logic                                          head_paired;
  logic                                          head_two;
  logic                                          head_split;
  logic                                          split_second;
  logic        [             4:0]                row_step;
  logic                                          row_last;
  logic signed [   REF_COORD_W:0]                upper_y;
  logic signed [   REF_COORD_W:0]                lower_y;
  logic        [ OUT_COUNT_W-1:0]                out_count;
  logic                                          out_push;
  // credits keep the queue from filling, so its ready is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                          out_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  ref_row_t                                      out_row;

  logic                                          issue_valid;
  logic        [SLOT_INDEX_W-1:0]                issue_slot;
  logic        [   PIX_DIM_W-1:0]                issue_upper_y;
  logic        [   PIX_DIM_W-1:0]                issue_lower_y;
  logic                                          issue_upper;
  logic                                          issue_lower;
  logic                                          issue_push;
  logic                                          issue_last;

  logic                                          read_valid;
  logic                                          read_gray;
  logic                                          read_upper;
  logic                                          read_lower;
  logic                                          read_push;
  logic                                          read_last;
  logic                                          read_upper_error;
  logic                                          read_lower_error;
  logic                                          read_upper_half;
  logic                                          read_lower_half;
  logic        [      BANK_W-1:0]                read_c0_bank;
  logic        [   ROW_BYTES-1:0][WIN_IDX_W-1:0] read_index;
  logic        [   ROW_BYTES-1:0]                read_zero;

  function automatic logic [PIX_DIM_W-1:0] clamp_y(input logic signed [REF_COORD_W:0] y,
                                                   input logic [PIX_DIM_W-1:0] y_max);
    if (y < 0) begin
      return '0;
    end else if (y > $signed((REF_COORD_W + 1)'(y_max))) begin
      return y_max;
    end
    return PIX_DIM_W'(y);
  endfunction

  assign head = SLOT_INDEX_W'(rd_ptr);
  assign head_ready = (rd_ptr != wr_ptr) && looked_up[head] &&
      !(fill_done - tickets[head] >= FILL_PTR_W'(1 << (FILL_PTR_W - 1)));
  assign issue = head_ready && (32'(out_count) + 32'(issue_valid) + 32'(read_valid) < OUT_DEPTH);
  assign head_paired = cmds[head].chroma ? ({cmds[head].width, 1'b0} <= 6'(REF_PAIR_SAMPLES)) :
      (cmds[head].width <= 5'(REF_PAIR_SAMPLES));
  assign head_two = head_paired && (row_count + 1'b1 < cmds[head].height);
  assign head_split = head_two && (cmds[head].map == MAP_SPLIT || cmds[head].map == MAP_WEAVE);
  assign row_step = head_two ? 5'd2 : 5'd1;
  assign row_last = (row_count + row_step >= cmds[head].height) && !(head_split && !split_second);
  assign upper_y = (REF_COORD_W + 1)'(cmds[head].y) + (REF_COORD_W + 1)'(row_count);
  assign lower_y = upper_y + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      done_seq <= '0;
      looked_up <= '0;
      row_count <= '0;
      split_second <= 1'b0;
      issue_valid <= 1'b0;
    end else begin
      done_seq <= rd_ptr;
      if (flush) begin
        rd_ptr <= wr_ptr;
        looked_up <= '0;
        row_count <= '0;
        split_second <= 1'b0;
        issue_valid <= 1'b0;
      end else begin
        issue_valid <= issue;
        if (slot_alloc) wr_ptr <= wr_ptr + 1'b1;
        if (step_take && step.last_in_cmd) looked_up[SLOT_INDEX_W'(step.seq)] <= 1'b1;
        if (issue && head_split && !split_second) begin
          split_second <= 1'b1;
        end else if (issue) begin
          split_second <= 1'b0;
          row_count <= row_last ? '0 : row_count + row_step;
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
      issue_upper <= !split_second;
      issue_lower <= head_two && !(head_split && !split_second);
      issue_push <= !(head_split && !split_second);
      issue_upper_y <= clamp_y(upper_y, cmds[head].y_max);
      issue_lower_y <= clamp_y(lower_y, cmds[head].y_max);
    end
  end

  // storage row of each clamped row, and its line in each column
  typedef struct packed {
    logic [MB_Y_W-1:0]    m;
    logic [3:0]           slot_row;
    logic [1:0]           k;
    logic [1:0]           m_off;
    logic [SET_ROW_W-1:0] set_row;
  } row_place_t;

  // only the placement fields of the command are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic row_place_t place_row(input row_cmd_t cmd, input logic [PIX_DIM_W-1:0] y);
    row_place_t place;
    if (cmd.chroma) begin
      case (cmd.map)
        MAP_FIELD: begin
          place.m = MB_Y_W'(y >> 2);
          place.slot_row = {1'b0, cmd.bottom, y[1:0]};
        end
        MAP_SPLIT: begin
          place.m = MB_Y_W'(y >> 3);
          place.slot_row = {1'b0, y[0], y[2:1]};
        end
        MAP_WEAVE: begin
          place.m = MB_Y_W'(y >> 2);
          place.slot_row = {1'b0, y[1:0], cmd.bottom};
        end
        default: begin
          place.m = MB_Y_W'(y >> 3);
          place.slot_row = {1'b0, y[2:0]};
        end
      endcase
    end else begin
      case (cmd.map)
        MAP_FIELD: begin
          place.m = MB_Y_W'(y >> 3);
          place.slot_row = {cmd.bottom, y[2:0]};
        end
        MAP_SPLIT: begin
          place.m = MB_Y_W'(y >> 4);
          place.slot_row = {y[0], y[3:1]};
        end
        MAP_WEAVE: begin
          place.m = MB_Y_W'(y >> 3);
          place.slot_row = {y[2:0], cmd.bottom};
        end
        default: begin
          place.m = MB_Y_W'(y >> 4);
          place.slot_row = y[3:0];
        end
      endcase
    end
    place.k = place.slot_row[3:2];
    place.m_off = 2'(place.m - cmd.m0);
    place.set_row = (cmd.chroma ? {place.m[2:0], place.k[0]} : {place.m[1:0], place.k}) ^ cmd.hash;
    return place;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  row_cmd_t   issue_cmd;
  row_place_t upper_place;
  row_place_t lower_place;
  /* verilator lint_on UNUSEDSIGNAL */

  assign issue_cmd   = cmds[issue_slot];
  assign upper_place = place_row(issue_cmd, issue_upper_y);
  assign lower_place = place_row(issue_cmd, issue_lower_y);

  // Each bank holds one column of the window in two RAMs, split by the low bit of the row.
  // Two rows that meet in one RAM were clamped to the same stored row and share its read.
  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] upper_addr;
  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] lower_addr;
  logic [NUM_BANKS-1:0]                  bank_used;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [1:0] col;
      col = 2'(b) - issue_cmd.c0_bank;
      bank_used[b] = issue_valid && !issue_cmd.gray && (col <= issue_cmd.ncol_m1);
      upper_addr[b] = {
        upper_place.set_row,
        ways[issue_slot][col][upper_place.m_off][upper_place.k],
        upper_place.slot_row[1:0]
      };
      lower_addr[b] = {
        lower_place.set_row,
        ways[issue_slot][col][lower_place.m_off][lower_place.k],
        lower_place.slot_row[1:0]
      };
    end
    for (int r = 0; r < NUM_RAMS; r++) begin
      logic upper_hit;
      logic lower_hit;
      upper_hit = issue_upper && upper_addr[r%NUM_BANKS][0] == 1'(r / NUM_BANKS);
      lower_hit = issue_lower && lower_addr[r%NUM_BANKS][0] == 1'(r / NUM_BANKS);
      ram_rd_en[r] = bank_used[r%NUM_BANKS] && (upper_hit || lower_hit);
      ram_rd_addr[r] = upper_hit ? upper_addr[r%NUM_BANKS] : lower_addr[r%NUM_BANKS];
    end
  end

  // row errors, one flag per stored row
  logic [BANK_DEPTH-1:0] errors[NUM_BANKS];
  logic [NUM_BANKS-1:0] upper_error;
  logic [NUM_BANKS-1:0] lower_error;

  always_ff @(posedge clk) begin
    if (err_wr_en) begin
      errors[err_wr_bank][err_wr_addr] <= err_wr_data;
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      upper_error[b] = bank_used[b] && issue_upper && errors[b][upper_addr[b]];
      lower_error[b] = bank_used[b] && issue_lower && errors[b][lower_addr[b]];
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
      read_upper <= issue_upper;
      read_lower <= issue_lower;
      read_push <= issue_push;
      read_last <= issue_last;
      read_gray <= issue_cmd.gray;
      read_upper_error <= |upper_error || issue_cmd.gray;
      read_lower_error <= |lower_error || issue_cmd.gray;
      read_upper_half <= upper_place.slot_row[0];
      read_lower_half <= lower_place.slot_row[0];
      read_c0_bank <= issue_cmd.c0_bank;
      read_index <= issue_index;
      read_zero <= issue_zero;
    end
  end

  // gather the rows from the RAMs read
  logic [WINDOW_BYTES-1:0][PIX_W-1:0] upper_window;
  logic [WINDOW_BYTES-1:0][PIX_W-1:0] lower_window;
  logic [   ROW_BYTES-1:0][PIX_W-1:0] upper_pix;
  logic [   ROW_BYTES-1:0][PIX_W-1:0] lower_pix;
  logic [   ROW_BYTES-1:0][PIX_W-1:0] held_pix;
  logic                               held_error;

  always_comb begin
    for (int c = 0; c < MAX_COLS; c++) begin
      logic [BANK_W-1:0] bank;
      bank = BANK_W'(read_c0_bank + BANK_W'(c));
      upper_window[c*BEAT_BYTES+:BEAT_BYTES] = ram_rd_data[{read_upper_half, bank}];
      lower_window[c*BEAT_BYTES+:BEAT_BYTES] = ram_rd_data[{read_lower_half, bank}];
    end
    for (int j = 0; j < ROW_BYTES; j++) begin
      upper_pix[j] = read_gray ? GRAY_SAMPLE : upper_window[read_index[j]];
      lower_pix[j] = read_gray ? GRAY_SAMPLE : lower_window[read_index[j]];
      if (read_zero[j]) begin
        upper_pix[j] = '0;
        lower_pix[j] = '0;
      end
    end
    out_row.pix = read_upper ? upper_pix : held_pix;
    out_row.pix_below = read_lower ? lower_pix : '0;
    out_row.last = read_last;
    out_row.error = (read_upper ? read_upper_error : held_error) ||
        (read_lower && read_lower_error);
  end

  // upper row of a split pair, waiting for its lower row
  always_ff @(posedge clk) begin
    if (read_valid && !read_push) begin
      held_pix   <= upper_pix;
      held_error <= read_upper_error;
    end
  end

  assign out_push = read_valid && read_push && !flush;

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
