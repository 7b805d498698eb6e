module hv_interp_buf
  import hv_pkg::*;
  import hv_interp_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            clear,
    input  logic                            cfg_mono,
    input  logic                            wgt_valid_s9,
    // only the write fields of the tag are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  row_tag_t                        wgt_tag_s9,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [LANES-1:0][PIX_W-1:0] wgt_pix_s9,
    output logic                            buf_seq_free_valid,
    output logic                            buf_seq_free_bank,
    output logic                            interp_ipred_pix_valid,
    input  logic                            ipred_interp_pix_ready,
    output pix_blk_t                        interp_ipred_pix,
    output logic                            buf_idle
);

  localparam int unsigned PAIR_W = 2 * PIX_W;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [PIX_W-1:0] MONO_CHROMA = 8'd128;

  // Each row is rotated across the pair RAMs by a skew of its row number. Luma rows 2m and
  // 2m + 1 sit four RAMs apart and chroma rows two apart, so the two rows of a paired write and
  // the four rows of a 4x4 block each fall in different RAMs.
  function automatic logic [2:0] row_skew(input logic chroma, input logic [1:0] row);
    return chroma ? {row, 1'b0} : {row[0], row[1], 1'b0};
  endfunction

  logic [     PAIRS-1:0]                 wr_en_s10;
  logic [     PAIRS-1:0][BUF_ADDR_W-1:0] wr_addr_s10;
  logic [     PAIRS-1:0][    PAIR_W-1:0] wr_data_s10;
  logic                                  done_s10;
  logic                                  done_bank_s10;
  logic [     PAIRS-1:0][    PAIR_W-1:0] pairs_s9;
  logic [  MB_ROW_W-1:0]                 below_row_s9;
  logic [           2:0]                 upper_rotate_s9;
  logic [           2:0]                 lower_rotate_s9;
  logic [     PAIRS-1:0]                 upper_en_s9;
  logic [     PAIRS-1:0]                 lower_en_s9;
  logic [BUF_ADDR_W-1:0]                 bank_base_s9;
  logic [           2:0]                 lower_first_s9;

  assign pairs_s9 = wgt_pix_s9;
  assign below_row_s9 = wgt_tag_s9.mb_row + 1'b1;
  assign upper_rotate_s9 = wgt_tag_s9.pair_shift + row_skew(
      wgt_tag_s9.chroma, wgt_tag_s9.mb_row[1:0]
  );
  assign lower_rotate_s9 = wgt_tag_s9.pair_shift + row_skew(wgt_tag_s9.chroma, below_row_s9[1:0]);
  assign bank_base_s9 = wgt_tag_s9.bank ? BUF_ADDR_W'(MB_ROWS) : '0;
  assign lower_first_s9 = wgt_tag_s9.chroma ? 3'd2 : 3'd4;

  // the second row of a paired transfer starts at pair 4 for luma and pair 2 for Cb and Cr
  always_comb begin
    for (int lane = 0; lane < PAIRS; lane++) begin
      upper_en_s9[lane] = wgt_tag_s9.pair_mask[3'(lane-int'(upper_rotate_s9))];
      lower_en_s9[lane] = wgt_tag_s9.paired && wgt_tag_s9.pair_mask[3'(lane-int'(lower_rotate_s9))];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_s10 <= '0;
      done_s10  <= 1'b0;
    end else if (clear) begin
      wr_en_s10 <= '0;
      done_s10  <= 1'b0;
    end else begin
      wr_en_s10 <= wgt_valid_s9 ? (upper_en_s9 | lower_en_s9) : '0;
      done_s10  <= wgt_valid_s9 && wgt_tag_s9.mb_done;
    end
  end

  always_ff @(posedge clk) begin
    if (wgt_valid_s9) begin
      done_bank_s10 <= wgt_tag_s9.bank;
      for (int lane = 0; lane < PAIRS; lane++) begin
        if (upper_en_s9[lane]) begin
          wr_addr_s10[lane] <= bank_base_s9 + BUF_ADDR_W'(wgt_tag_s9.mb_row);
          wr_data_s10[lane] <= pairs_s9[3'(lane-int'(upper_rotate_s9))];
        end else begin
          wr_addr_s10[lane] <= bank_base_s9 + BUF_ADDR_W'(below_row_s9);
          wr_data_s10[lane] <= pairs_s9[3'(lane-int'(lower_rotate_s9)+int'(lower_first_s9))];
        end
      end
    end
  end

  // drain of a complete bank, one block per cycle
  logic [            1:0]                 bank_ready;
  logic                                   drain_bank;
  logic [  BLK_IDX_W-1:0]                 drain_blk;
  logic                                   read_issue;
  logic                                   read_valid;
  logic [  BLK_IDX_W-1:0]                 read_blk;
  logic [OUT_COUNT_W-1:0]                 out_count;
  // the read credit keeps the FIFO from filling, and the bound checker confirms it
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [            1:0]                 read_col;
  logic [   MB_ROW_W-1:0]                 read_row;
  logic                                   read_chroma;
  logic [      PAIRS-1:0][BUF_ADDR_W-1:0] rd_addr;
  logic [      PAIRS-1:0][    PAIR_W-1:0] rd_data;

  assign read_issue = bank_ready[drain_bank] && (32'(out_count) + 32'(read_valid) < OUT_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_ready <= '0;
      drain_bank <= 1'b0;
      drain_blk <= '0;
      read_valid <= 1'b0;
      buf_seq_free_valid <= 1'b0;
    end else if (clear) begin
      bank_ready <= '0;
      drain_bank <= 1'b0;
      drain_blk <= '0;
      read_valid <= 1'b0;
      buf_seq_free_valid <= 1'b0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (done_s10 && done_bank_s10 == 1'(bank)) begin
          bank_ready[bank] <= 1'b1;
        end else if (read_issue && drain_bank == 1'(bank) &&
                     drain_blk == BLK_IDX_W'(NUM_BLKS - 1)) begin
          bank_ready[bank] <= 1'b0;
        end
      end
      read_valid <= read_issue;
      buf_seq_free_valid <= 1'b0;
      if (read_issue) begin
        if (drain_blk == BLK_IDX_W'(NUM_BLKS - 1)) begin
          drain_blk <= '0;
          drain_bank <= !drain_bank;
          buf_seq_free_valid <= 1'b1;
        end else begin
          drain_blk <= drain_blk + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_blk <= drain_blk;
      buf_seq_free_bank <= drain_bank;
    end
  end

  // block position, luma in luma4x4BlkIdx order, then Cb and Cr in raster order
  always_comb begin
    read_col = {drain_blk[2], drain_blk[0]};
    read_chroma = drain_blk >= BLK_IDX_W'(16);
    if (!read_chroma) begin
      read_row = MB_ROW_W'({drain_blk[3], drain_blk[1], 2'b00});
    end else begin
      read_row = MB_ROW_W'(CHROMA_ROW_BASE) + MB_ROW_W'({drain_blk[1], 2'b00});
    end
    for (int lane = 0; lane < PAIRS; lane++) begin
      logic [1:0] skew;
      logic [1:0] block_row;
      skew = 2'(lane / 2) - read_col;
      block_row = read_chroma ? skew : {skew[0], skew[1]};
      rd_addr[lane] = (drain_bank ? BUF_ADDR_W'(MB_ROWS) : '0) + BUF_ADDR_W'(read_row) +
          BUF_ADDR_W'(block_row);
    end
  end

  for (genvar lane = 0; lane < PAIRS; lane++) begin : g_lane
    hv_ram_1r1w #(
        .WIDTH(PAIR_W),
        .DEPTH(BUF_DEPTH)
    ) u_ram (
        .clk(clk),
        .wr_en(wr_en_s10[lane]),
        .wr_addr(wr_addr_s10[lane]),
        .wr_data(wr_data_s10[lane]),
        .rd_en(read_issue),
        .rd_addr(rd_addr[lane]),
        .rd_data(rd_data[lane])
    );
  end

  // block assembly
  pix_blk_t read_pix;
  logic [1:0] out_col;
  logic out_chroma;

  always_comb begin
    out_col = {read_blk[2], read_blk[0]};
    out_chroma = read_blk >= BLK_IDX_W'(16);
    read_pix.blk = read_blk;
    for (int row = 0; row < 4; row++) begin
      logic [2:0] lane;
      lane = {out_col, 1'b0} + row_skew(out_chroma, 2'(row));
      read_pix.pix[4*row+0] = rd_data[lane][PIX_W-1:0];
      read_pix.pix[4*row+1] = rd_data[lane][PAIR_W-1:PIX_W];
      read_pix.pix[4*row+2] = rd_data[lane+1][PIX_W-1:0];
      read_pix.pix[4*row+3] = rd_data[lane+1][PAIR_W-1:PIX_W];
    end
    if (cfg_mono && read_blk >= BLK_IDX_W'(16)) begin
      read_pix.pix = {16{MONO_CHROMA}};
    end
  end

  hv_fifo #(
      .WIDTH($bits(pix_blk_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(read_valid),
      .in_ready(out_in_ready),
      .in_data(read_pix),
      .out_valid(interp_ipred_pix_valid),
      .out_ready(ipred_interp_pix_ready),
      .out_data(interp_ipred_pix),
      .count(out_count)
  );

  assign buf_idle = (bank_ready == '0) && !read_valid && (out_count == '0) && !done_s10 &&
      (wr_en_s10 == '0);

endmodule
