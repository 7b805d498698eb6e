module hv_dbf_in
  import hv_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                clear,
    input  logic                                pix_valid,
    output logic                                pix_ready,
    input  pix_blk_t                            pix,
    input  logic                                mb_valid,
    output logic                                mb_ready,
    input  mb_rec_t                             mb,
    output logic                                rec_valid,
    input  logic                                rec_pop,
    output mb_rec_t                             rec,
    input  logic                                blk_rd_en,
    input  logic     [BLK_IDX_W-1:0]            blk_rd_idx,
    output logic     [         15:0][PIX_W-1:0] blk_rd_data,
    output logic                                partial
);

  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned RAM_DEPTH = NUM_BANKS << BLK_IDX_W;

  logic write_bank;
  logic read_bank;
  logic [1:0] rec_count;

  // one record per full bank, so a full record queue means both banks are full
  hv_fifo #(
      .WIDTH($bits(mb_rec_t)),
      .DEPTH(NUM_BANKS)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (mb_valid),
      .in_ready (mb_ready),
      .in_data  (mb),
      .out_valid(rec_valid),
      .out_ready(rec_pop),
      .out_data (rec),
      .count    (rec_count)
  );

  assign pix_ready = (rec_count != 2'(NUM_BANKS));

  hv_ram_1r1w #(
      .WIDTH(PIX_W * 16),
      .DEPTH(RAM_DEPTH)
  ) u_in_ram (
      .clk    (clk),
      .wr_en  (pix_valid && pix_ready),
      .wr_addr({write_bank, pix.blk}),
      .wr_data(pix.pix),
      .rd_en  (blk_rd_en),
      .rd_addr({read_bank, blk_rd_idx}),
      .rd_data(blk_rd_data)
  );

  // banks switch on the record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_bank <= 1'b0;
      read_bank  <= 1'b0;
      partial    <= 1'b0;
    end else if (clear) begin
      write_bank <= 1'b0;
      read_bank  <= 1'b0;
      partial    <= 1'b0;
    end else begin
      if (mb_valid && mb_ready) begin
        write_bank <= !write_bank;
        partial    <= 1'b0;
      end else if (pix_valid && pix_ready) begin
        partial <= 1'b1;
      end
      if (rec_pop) begin
        read_bank <= !read_bank;
      end
    end
  end

endmodule
