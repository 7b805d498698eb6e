module hv_vld_coef
  import hv_pkg::*;
  import hv_vld_pkg::*;
#(
    localparam int unsigned RAM_BANKS = 4,
    localparam int unsigned RAM_DEPTH = 16,
    localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH),
    localparam int unsigned BLK_W = 16 * COEF_W
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic [1:0] field_scan,

    input logic                         op_valid,
    input place_op_t                    op,
    input logic      [15:0][COEF_W-1:0] levels,

    input logic        pcm_valid,
    input logic [31:0] pcm_word,
    input logic [ 1:0] pcm_plane,
    input logic [ 5:0] pcm_index,
    input logic        pcm_bank,

    input logic      blk_valid,
    input coef_blk_t blk,
    input logic      blk_bank,

    input  logic                          bank_clear,
    input  logic                          bank_clear_sel,
    output logic [1:0][NUM_COEF_BLKS-1:0] coef_sent,
    output logic                          coef_idle,

    input  logic                 rd_en,
    input  logic                 rd_bank,
    input  logic [BLK_IDX_W-1:0] rd_blk,
    output logic [    BLK_W-1:0] rd_data
);

  localparam logic [1:0] PLANE_LUMA = 2'd0;
  localparam logic [1:0] PLANE_CB = 2'd1;

  // frame and field scans (ITU-T H.264, tables 8-12 and 8-13), scan index to raster
  localparam logic [15:0][3:0] ZIGZAG_4X4 = {
    4'd15,
    4'd14,
    4'd11,
    4'd7,
    4'd10,
    4'd13,
    4'd12,
    4'd9,
    4'd6,
    4'd3,
    4'd2,
    4'd5,
    4'd8,
    4'd4,
    4'd1,
    4'd0
  };
  localparam logic [15:0][3:0] FIELD_4X4 = {
    4'd15,
    4'd11,
    4'd7,
    4'd3,
    4'd14,
    4'd10,
    4'd6,
    4'd2,
    4'd13,
    4'd9,
    4'd5,
    4'd12,
    4'd8,
    4'd1,
    4'd4,
    4'd0
  };
  localparam logic [63:0][5:0] ZIGZAG_8X8 = {
    6'd63,
    6'd62,
    6'd55,
    6'd47,
    6'd54,
    6'd61,
    6'd60,
    6'd53,
    6'd46,
    6'd39,
    6'd31,
    6'd38,
    6'd45,
    6'd52,
    6'd59,
    6'd58,
    6'd51,
    6'd44,
    6'd37,
    6'd30,
    6'd23,
    6'd15,
    6'd22,
    6'd29,
    6'd36,
    6'd43,
    6'd50,
    6'd57,
    6'd56,
    6'd49,
    6'd42,
    6'd35,
    6'd28,
    6'd21,
    6'd14,
    6'd7,
    6'd6,
    6'd13,
    6'd20,
    6'd27,
    6'd34,
    6'd41,
    6'd48,
    6'd40,
    6'd33,
    6'd26,
    6'd19,
    6'd12,
    6'd5,
    6'd4,
    6'd11,
    6'd18,
    6'd25,
    6'd32,
    6'd24,
    6'd17,
    6'd10,
    6'd3,
    6'd2,
    6'd9,
    6'd16,
    6'd8,
    6'd1,
    6'd0
  };
  localparam logic [63:0][5:0] FIELD_8X8 = {
    6'd63,
    6'd55,
    6'd47,
    6'd39,
    6'd31,
    6'd23,
    6'd62,
    6'd54,
    6'd46,
    6'd38,
    6'd15,
    6'd7,
    6'd30,
    6'd61,
    6'd53,
    6'd45,
    6'd37,
    6'd22,
    6'd14,
    6'd29,
    6'd60,
    6'd52,
    6'd44,
    6'd36,
    6'd21,
    6'd6,
    6'd13,
    6'd28,
    6'd59,
    6'd51,
    6'd43,
    6'd35,
    6'd20,
    6'd5,
    6'd12,
    6'd27,
    6'd58,
    6'd50,
    6'd42,
    6'd34,
    6'd19,
    6'd4,
    6'd11,
    6'd26,
    6'd57,
    6'd49,
    6'd41,
    6'd18,
    6'd3,
    6'd10,
    6'd33,
    6'd56,
    6'd48,
    6'd40,
    6'd25,
    6'd2,
    6'd17,
    6'd32,
    6'd24,
    6'd9,
    6'd1,
    6'd16,
    6'd8,
    6'd0
  };

  // collection flops, quadrant major, each quadrant in raster order
  logic [63:0][COEF_W-1:0] collect;

  // values of the operation per scan position
  logic [15:0] scan_write;
  logic [15:0][COEF_W-1:0] scan_value;

  always_comb begin
    for (int pos = 0; pos < 16; pos++) begin
      logic [3:0] level_index;
      logic in_range;
      logic in_lower;
      in_range = op.upper.valid && (5'(pos) >= op.upper.low) && (5'(pos) <= op.upper.high);
      in_lower = op.lower.valid && (5'(pos) >= op.lower.low) && (5'(pos) <= op.lower.high);
      level_index = (in_range ? op.upper.base[3:0] : op.lower.base[3:0]) - 4'(pos);
      scan_write[pos] = op_valid && (in_range || in_lower);
      scan_value[pos] = levels[level_index];
    end
  end

  // raster destination of every scan position
  function automatic logic [5:0] quadrant_index(input logic [5:0] raster8);
    return {raster8[5], raster8[2], raster8[4:3], raster8[1:0]};
  endfunction

  logic [63:0] collect_write;
  logic [63:0][COEF_W-1:0] collect_value;

  always_comb begin
    collect_write = '0;
    collect_value = '0;
    unique case (op.scan)
      SCAN_8X8: begin
        for (int pos = 0; pos < 16; pos++) begin
          logic [5:0] raster8;
          logic [5:0] dest;
          raster8 = field_scan[op.bank] ? FIELD_8X8[4*pos+32'(op.sub)] : ZIGZAG_8X8[4*pos+32'(op.sub)];
          dest = quadrant_index(raster8);
          if (scan_write[pos]) begin
            collect_write[dest] = 1'b1;
            collect_value[dest] = scan_value[pos];
          end
        end
      end
      SCAN_2X2: begin
        for (int pos = 0; pos < 4; pos++) begin
          collect_write[pos] = scan_write[pos];
          collect_value[pos] = scan_value[pos];
        end
      end
      default: begin
        for (int pos = 0; pos < 16; pos++) begin
          logic [3:0] dest;
          dest = field_scan[op.bank] ? FIELD_4X4[pos] : ZIGZAG_4X4[pos];
          collect_write[6'(dest)] = scan_write[pos];
          collect_value[6'(dest)] = scan_value[pos];
        end
      end
    endcase

    // pcm words, four samples of one row of a 4x4 block
    if (pcm_valid) begin
      logic [1:0] column;
      logic [1:0] row;
      if (pcm_plane == PLANE_LUMA) begin
        column = pcm_index[1:0];
        row = pcm_index[3:2];
      end else begin
        column = {1'b0, pcm_index[0]};
        row = pcm_index[2:1];
      end
      for (int sample = 0; sample < 4; sample ++) begin
        collect_write[{column, row, 2'(sample)}] = 1'b1;
        collect_value[{column, row, 2'(sample)}] = COEF_W'(pcm_word[8*(3-sample)+:8]);
      end
    end
  end

  // writer, at most one block per ram bank and cycle
  logic [3:0] write_pending;
  logic [3:0][BLK_IDX_W-1:0] write_blk;
  logic write_bank;
  logic any_coded;
  logic [3:0] write_now;
  logic [RAM_BANKS-1:0] ram_write;
  logic [RAM_BANKS-1:0][RAM_ADDR_W-1:0] ram_write_addr;
  logic [RAM_BANKS-1:0][BLK_W-1:0] ram_write_data;

  always_comb begin
    logic [RAM_BANKS-1:0] used;
    used = '0;
    write_now = '0;
    ram_write = '0;
    ram_write_addr = '0;
    ram_write_data = '0;
    for (int quad = 0; quad < 4; quad++) begin
      logic [1:0] ram;
      ram = write_blk[quad][1:0];
      if (write_pending[quad] && !used[ram]) begin
        used[ram] = 1'b1;
        write_now[quad] = 1'b1;
        ram_write[ram] = 1'b1;
        ram_write_addr[ram] = {write_bank, write_blk[quad][4:2]};
        ram_write_data[ram] = collect[16*quad+:16];
      end
    end

    // whole blocks of the CABAC decoder, never at the same time as the collection
    if (blk_valid) begin
      ram_write[blk.blk[1:0]] = 1'b1;
      ram_write_addr[blk.blk[1:0]] = {blk_bank, blk.blk[4:2]};
      ram_write_data[blk.blk[1:0]] = blk.coef;
    end
  end

  // block ends and pcm strips that start a write
  logic start_write;
  logic [3:0] start_pending;
  logic [3:0][BLK_IDX_W-1:0] start_blk;
  logic start_bank;

  always_comb begin
    start_write = 1'b0;
    start_pending = '0;
    start_blk = '0;
    start_bank = op.bank;
    if (op_valid && op.last) begin
      if (op.scan == SCAN_8X8) begin
        if (op.sub == 2'd3 && (any_coded || op.coded)) begin
          start_write   = 1'b1;
          start_pending = 4'hf;
          for (int quad = 0; quad < 4; quad++) begin
            start_blk[quad] = op.blk + BLK_IDX_W'(quad);
          end
        end
      end else if (op.coded) begin
        start_write   = 1'b1;
        start_pending = 4'h1;
        start_blk[0]  = op.blk;
      end
    end
    if (pcm_valid) begin
      start_bank = pcm_bank;
      if (pcm_plane == PLANE_LUMA && pcm_index[3:0] == 4'hf) begin
        start_write   = 1'b1;
        start_pending = 4'hf;
        for (int quad = 0; quad < 4; quad++) begin
          start_blk[quad] = {1'b0, pcm_index[5], 1'(quad / 2), pcm_index[4], 1'(quad % 2)};
        end
      end else if (pcm_plane != PLANE_LUMA && pcm_index[2:0] == 3'h7) begin
        start_write   = 1'b1;
        start_pending = 4'h3;
        for (int quad = 0; quad < 2; quad++) begin
          start_blk[quad] = ((pcm_plane == PLANE_CB) ? BLK_IDX_W'(BLK_CB_AC) : BLK_IDX_W'(BLK_CR_AC))
              + {2'b00, pcm_index[3], 1'(quad)};
        end
      end
    end
  end

  logic writer_finishing;
  assign writer_finishing = (write_pending != '0) && ((write_pending & ~write_now) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pending <= '0;
      any_coded <= 1'b0;
    end else if (abort) begin
      write_pending <= '0;
      any_coded <= 1'b0;
    end else begin
      if (start_write) begin
        write_pending <= start_pending;
      end else begin
        write_pending <= write_pending & ~write_now;
      end
      if (op_valid && op.last && op.scan == SCAN_8X8) begin
        any_coded <= (op.sub == 2'd3) ? 1'b0 : (any_coded || op.coded);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_write) begin
      write_blk  <= start_blk;
      write_bank <= start_bank;
    end
  end

  // the clear of a finished block never hides a write of the same cycle, an abort clears everything
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect <= '0;
    end else if (abort) begin
      collect <= '0;
    end else begin
      for (int entry = 0; entry < 64; entry++) begin
        if (collect_write[entry]) begin
          collect[entry] <= collect_value[entry];
        end else if (writer_finishing) begin
          collect[entry] <= '0;
        end
      end
    end
  end

  // blocks per macroblock bank, counted from the cycle their write is committed
  logic [1:0][NUM_COEF_BLKS-1:0] sent_q;
  logic [NUM_COEF_BLKS-1:0] start_sent;

  always_comb begin
    start_sent = '0;
    for (int quad = 0; quad < 4; quad++) begin
      if (start_pending[quad]) begin
        start_sent[start_blk[quad]] = 1'b1;
      end
    end
    for (int bank = 0; bank < 2; bank++) begin
      coef_sent[bank] = sent_q[bank];
      if (start_write && start_bank == 1'(bank)) begin
        coef_sent[bank] = coef_sent[bank] | start_sent;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (bank_clear && bank_clear_sel == 1'(bank)) begin
          sent_q[bank] <= (start_write && start_bank == 1'(bank)) ? start_sent : '0;
        end else begin
          sent_q[bank] <= coef_sent[bank];
        end
      end
    end
  end

  assign coef_idle = !op_valid && (write_pending == '0);

  // block store, bank by the low bits of the block index
  logic [RAM_BANKS-1:0][BLK_W-1:0] ram_read_data;
  logic [1:0] read_ram;

  for (genvar ram = 0; ram < RAM_BANKS; ram++) begin : g_ram
    hv_ram_1r1w #(
        .WIDTH(BLK_W),
        .DEPTH(RAM_DEPTH)
    ) u_blocks (
        .clk    (clk),
        .wr_en  (ram_write[ram]),
        .wr_addr(ram_write_addr[ram]),
        .wr_data(ram_write_data[ram]),
        .rd_en  (rd_en && rd_blk[1:0] == 2'(ram)),
        .rd_addr({rd_bank, rd_blk[4:2]}),
        .rd_data(ram_read_data[ram])
    );
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      read_ram <= rd_blk[1:0];
    end
  end

  assign rd_data = ram_read_data[read_ram];

endmodule
