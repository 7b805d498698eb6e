module hv_nbr_store
  import hv_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      start,
    input  logic                      enable,
    input  logic                      cfg_write,
    input  logic       [  ADDR_W-1:0] cfg_base,
    input  logic       [MB_DIM_W-1:0] cfg_width,
    input  logic                      cfg_mbaff,
    input  logic                      cfg_field,
    input  logic                      cfg_bottom,
    // records from hv_mvp
    input  logic                      rec_valid,
    output logic                      rec_ready,
    input  mot_store_t                rec,
    // motion store writes
    output logic                      wr_req_valid,
    input  logic                      wr_req_ready,
    output mem_req_t                  wr_req,
    output logic                      wr_data_valid,
    input  logic                      wr_data_ready,
    output mem_wdata_t                wr_data,
    input  logic                      wr_rsp_valid,
    output logic                      idle
);

  localparam int unsigned BEATS = DPB_MOTION_MB_BYTES / BEAT_BYTES;
  localparam int unsigned BEAT_W = $clog2(BEATS);
  localparam int unsigned HALF_BEATS = BEATS / 2;
  localparam int unsigned HALF_SHIFT = $clog2(DPB_MOTION_MB_BYTES / 2);
  localparam int unsigned OUT_W = 5;

  logic                          take;
  logic                          held;
  logic [$bits(mot_store_t)-1:0] shift;
  logic [            BEAT_W-1:0] beat;
  logic                          beat_take;
  logic                          split;
  logic                          second_due;
  logic [            ADDR_W-1:0] entry_addr;
  logic [             OUT_W-1:0] outstanding;

  hv_nbr_walk u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (start),
      .base        (cfg_base),
      .cfg_width   (cfg_width),
      .cfg_pair    (cfg_mbaff),
      .cfg_repeat  (1'b0),
      .cfg_skip_row(cfg_field),
      .cfg_bottom  (cfg_bottom),
      .step        (take),
      .addr        (entry_addr)
  );

  // records of pictures that are not stored are taken and dropped
  assign rec_ready = enable && !held;
  assign take = rec_valid && rec_ready;

  // one 16-beat burst per entry, or two of 8 beats where the entry crosses
  // a 4 KB page, which happens when the motion area is only 128-byte aligned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
      beat <= '0;
      wr_req_valid <= 1'b0;
      second_due <= 1'b0;
      split <= 1'b0;
    end else if (clear) begin
      held <= 1'b0;
      beat <= '0;
      wr_req_valid <= 1'b0;
      second_due <= 1'b0;
      split <= 1'b0;
    end else begin
      if (take && cfg_write) begin
        held <= 1'b1;
        wr_req_valid <= 1'b1;
        split <= (entry_addr[11:HALF_SHIFT] == '1);
        second_due <= (entry_addr[11:HALF_SHIFT] == '1);
      end else if (wr_req_valid && wr_req_ready) begin
        wr_req_valid <= second_due;
        second_due   <= 1'b0;
      end
      if (beat_take) begin
        beat <= beat + 1'b1;
        if (beat == BEAT_W'(BEATS - 1)) begin
          held <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && cfg_write) begin
      wr_req.addr <= entry_addr;
      wr_req.len  <= (entry_addr[11:HALF_SHIFT] == '1) ? LEN_W'(HALF_BEATS - 1) : LEN_W'(BEATS - 1);
    end else if (wr_req_valid && wr_req_ready && second_due) begin
      wr_req.addr <= wr_req.addr + ADDR_W'(DPB_MOTION_MB_BYTES / 2);
    end
  end

  // the whole entry is held, so data can run from the first request on
  always_ff @(posedge clk) begin
    if (take && cfg_write) begin
      shift <= rec;
    end else if (beat_take) begin
      shift <= shift >> DATA_W;
    end
  end

  assign wr_data_valid = held;
  assign beat_take = wr_data_valid && wr_data_ready;
  assign wr_data.data = shift[DATA_W-1:0];
  assign wr_data.strb = '1;
  assign wr_data.last = (beat == BEAT_W'(BEATS - 1)) || (split && (beat == BEAT_W'(HALF_BEATS - 1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUT_W'(wr_req_valid && wr_req_ready) - OUT_W'(wr_rsp_valid);
    end
  end

  assign idle = !held && !wr_req_valid && (outstanding == '0);

endmodule
