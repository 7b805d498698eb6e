module hv_dbf_out
  import hv_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic                    tile_valid,
    output logic                    tile_ready,
    input  logic       [ADDR_W-1:0] tile_addr,
    input  logic       [DATA_W-1:0] tile_data,
    input  logic                    tile_last,
    input  logic                    nv_valid,
    output logic                    nv_ready,
    input  logic       [ADDR_W-1:0] nv_addr,
    input  logic       [DATA_W-1:0] nv_data,
    input  logic       [STRB_W-1:0] nv_strb,
    input  logic                    nv_last,
    output logic                    wr_req_valid,
    input  logic                    wr_req_ready,
    output mem_req_t                wr_req,
    output logic                    wr_data_valid,
    input  logic                    wr_data_ready,
    output mem_wdata_t              wr_data,
    input  logic                    wr_rsp_valid,
    output logic                    idle
);

  // the data queue stays below the flop limit of hv_fifo (28 beats of 145 bits), because the
  // ram form can drop out_valid for a cycle while it fetches, and write data must not gap in a burst
  localparam int unsigned DATA_DEPTH = 28;
  localparam int unsigned REQ_DEPTH = 4;
  localparam int unsigned CREDIT_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned OUTSTANDING_W = 10;
  localparam logic [7:0] LAST_BEAT_OF_PAGE = 8'hff;

  logic lock_valid;
  logic lock_nv;
  logic grant_nv;
  logic beat_valid;
  logic beat_ready;
  logic [ADDR_W-1:0] beat_addr;
  logic beat_close;
  mem_wdata_t beat;
  logic [3:0] open_beats;
  logic [ADDR_W-1:0] open_addr;
  logic data_ready;
  logic req_ready;
  logic push;
  mem_req_t req_in;
  logic data_out_valid;
  logic [CREDIT_W-1:0] credit;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic req_fire;
  logic data_fire;
  logic [$clog2(DATA_DEPTH+1)-1:0] data_count;
  logic [$clog2(REQ_DEPTH+1)-1:0] req_count;

  // a producer keeps the path until the last beat of its burst
  assign grant_nv = lock_valid ? lock_nv : !tile_valid;
  assign beat_valid = grant_nv ? nv_valid : tile_valid;
  assign beat_addr = grant_nv ? nv_addr : tile_addr;
  assign beat.data = grant_nv ? nv_data : tile_data;
  assign beat.strb = grant_nv ? nv_strb : '1;
  assign beat_ready = data_ready && req_ready;
  assign tile_ready = !grant_nv && beat_ready;
  assign nv_ready = grant_nv && beat_ready;
  assign push = beat_valid && beat_ready;

  // bursts close at the producer's last beat, at 16 beats and at a 4 KB boundary
  assign beat_close = (grant_nv ? nv_last : tile_last) || (open_beats == 4'(MAX_BURST_BEATS - 1)) ||
      (beat_addr[11:4] == LAST_BEAT_OF_PAGE);
  assign beat.last = beat_close;
  assign req_in.addr = (open_beats == '0) ? beat_addr : open_addr;
  assign req_in.len = LEN_W'(open_beats);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_valid <= 1'b0;
      lock_nv <= 1'b0;
      open_beats <= '0;
      open_addr <= '0;
    end else if (clear) begin
      lock_valid <= 1'b0;
      lock_nv <= 1'b0;
      open_beats <= '0;
      open_addr <= '0;
    end else if (push) begin
      lock_valid <= !(grant_nv ? nv_last : tile_last);
      lock_nv <= grant_nv;
      if (open_beats == '0) begin
        open_addr <= beat_addr;
      end
      open_beats <= beat_close ? '0 : open_beats + 4'd1;
    end
  end

  hv_fifo #(
      .WIDTH($bits(mem_wdata_t)),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (push),
      .in_ready (data_ready),
      .in_data  (beat),
      .out_valid(data_out_valid),
      .out_ready(data_fire),
      .out_data (wr_data),
      .count    (data_count)
  );

  // the request enters its queue with the last beat, so its whole burst is stored
  hv_fifo #(
      .WIDTH($bits(mem_req_t)),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (push && beat_close),
      .in_ready (req_ready),
      .in_data  (req_in),
      .out_valid(wr_req_valid),
      .out_ready(wr_req_ready),
      .out_data (wr_req),
      .count    (req_count)
  );

  // data beats go out only for accepted requests
  assign req_fire = wr_req_valid && wr_req_ready;
  assign wr_data_valid = (credit != '0) && data_out_valid;
  assign data_fire = wr_data_valid && wr_data_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit <= '0;
      outstanding <= '0;
    end else if (clear) begin
      credit <= '0;
      outstanding <= '0;
    end else begin
      credit <= credit + (req_fire ? CREDIT_W'(wr_req.len) + CREDIT_W'(1) : '0) - CREDIT_W'(data_fire);
      outstanding <= outstanding + OUTSTANDING_W'(req_fire) - OUTSTANDING_W'(wr_rsp_valid);
    end
  end

  assign idle = (data_count == '0) && (req_count == '0) && (open_beats == '0) && (outstanding == '0) &&
      !lock_valid;

endmodule
