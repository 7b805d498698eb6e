module hv_bsf_fetch
  import hv_pkg::*;
#(
    parameter int unsigned BUF_BEATS = 64,
    parameter int unsigned BURST_BEATS = 4,
    localparam int unsigned BEAT_ADDR_W = ADDR_W - 4,
    localparam int unsigned BUF_PTR_W = $clog2(BUF_BEATS),
    localparam int unsigned BUF_CNT_W = $clog2(BUF_BEATS + 1),
    localparam int unsigned BURST_W = $clog2(BURST_BEATS),
    localparam int unsigned STALE_W = 16
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clear,
    input logic                   flush,
    input logic                   launch,
    input logic                   launch_empty,
    input logic [BEAT_ADDR_W-1:0] launch_first_beat,
    input logic [BEAT_ADDR_W-1:0] launch_last_beat,

    output logic       bsf_mif_rd_req_valid,
    input  logic       mif_bsf_rd_req_ready,
    output mem_req_t   bsf_mif_rd_req,
    input  logic       mif_bsf_rd_rsp_valid,
    input  mem_rdata_t mif_bsf_rd_rsp,

    output logic              beat_valid,
    input  logic              beat_ready,
    output logic [DATA_W-1:0] beat_data,
    output logic              fetch_idle
);

  logic active;
  logic [BEAT_ADDR_W-1:0] next_beat;
  logic [BEAT_ADDR_W-1:0] last_beat;
  logic req_valid;
  mem_req_t req;
  logic [BUF_CNT_W-1:0] live_beats;
  logic [STALE_W-1:0] stale_beats;
  logic [BUF_PTR_W-1:0] write_ptr;
  logic [BUF_PTR_W-1:0] read_ptr;
  logic [BUF_CNT_W-1:0] stored_beats;
  logic ram_out_valid;

  // burst sizing, bursts end on a BURST_BEATS boundary so they never cross 4 KB
  logic [BEAT_ADDR_W-1:0] beats_after_next;
  logic [BURST_W:0] beats_to_boundary;
  logic [BURST_W:0] burst_beats;
  logic [BUF_CNT_W:0] free_beats;
  logic issue;
  logic req_accept;

  assign beats_after_next = last_beat - next_beat;
  assign beats_to_boundary = (BURST_W + 1)'(BURST_BEATS) - {1'b0, next_beat[BURST_W-1:0]};
  assign burst_beats = (beats_after_next < BEAT_ADDR_W'(beats_to_boundary))
      ? beats_after_next[BURST_W:0] + 1'b1 : beats_to_boundary;
  assign free_beats = (BUF_CNT_W + 1)'(BUF_BEATS) - (BUF_CNT_W + 1)'(stored_beats)
      - (BUF_CNT_W + 1)'(live_beats);
  assign req_accept = req_valid && mif_bsf_rd_req_ready;
  assign issue = active && !flush && (!req_valid || req_accept)
      && (free_beats >= (BUF_CNT_W + 1)'(burst_beats));

  assign bsf_mif_rd_req_valid = req_valid;
  assign bsf_mif_rd_req = req;

  // request register, a pending request survives a flush and returns stale data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else if (clear) begin
      req_valid <= 1'b0;
    end else if (issue) begin
      req_valid <= 1'b1;
    end else if (req_accept) begin
      req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      req.addr <= {next_beat, 4'h0};
      req.len  <= LEN_W'(burst_beats - 1'b1);
    end
  end

  // fetch cursor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      next_beat <= '0;
      last_beat <= '0;
    end else if (clear) begin
      active <= 1'b0;
    end else if (launch) begin
      active <= !launch_empty && (launch_first_beat <= launch_last_beat);
      next_beat <= launch_first_beat;
      last_beat <= launch_last_beat;
    end else if (flush) begin
      active <= 1'b0;
    end else if (issue) begin
      next_beat <= next_beat + BEAT_ADDR_W'(burst_beats);
      if (beats_after_next < BEAT_ADDR_W'(burst_beats)) begin
        active <= 1'b0;
      end
    end
  end

  // outstanding beats, responses arrive in order so the stale ones come first
  logic rsp_stale;
  logic rsp_live;
  logic [BUF_CNT_W-1:0] live_after_rsp;
  logic [STALE_W-1:0] stale_after_rsp;

  assign rsp_stale = mif_bsf_rd_rsp_valid && (stale_beats != '0);
  assign rsp_live = mif_bsf_rd_rsp_valid && (stale_beats == '0);
  assign live_after_rsp = live_beats - BUF_CNT_W'(rsp_live);
  assign stale_after_rsp = stale_beats - STALE_W'(rsp_stale);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_beats  <= '0;
      stale_beats <= '0;
    end else if (clear) begin
      live_beats  <= '0;
      stale_beats <= '0;
    end else if (flush) begin
      live_beats  <= '0;
      stale_beats <= stale_after_rsp + STALE_W'(live_after_rsp);
    end else begin
      live_beats  <= live_after_rsp + (issue ? BUF_CNT_W'(burst_beats) : '0);
      stale_beats <= stale_after_rsp;
    end
  end

  // prefetch buffer
  logic ram_write;
  logic ram_read;

  assign ram_write = rsp_live && !flush;
  assign ram_read  = (stored_beats != '0) && (!ram_out_valid || beat_ready) && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      stored_beats <= '0;
      ram_out_valid <= 1'b0;
    end else if (clear || flush) begin
      write_ptr <= '0;
      read_ptr <= '0;
      stored_beats <= '0;
      ram_out_valid <= 1'b0;
    end else begin
      if (ram_write) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (ram_read) begin
        read_ptr <= read_ptr + 1'b1;
      end
      if (ram_write != ram_read) begin
        stored_beats <= ram_write ? stored_beats + 1'b1 : stored_beats - 1'b1;
      end
      if (ram_read) begin
        ram_out_valid <= 1'b1;
      end else if (beat_ready) begin
        ram_out_valid <= 1'b0;
      end
    end
  end

  hv_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(BUF_BEATS)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(write_ptr),
      .wr_data(mif_bsf_rd_rsp.data),
      .rd_en  (ram_read),
      .rd_addr(read_ptr),
      .rd_data(beat_data)
  );

  assign beat_valid = ram_out_valid;
  assign fetch_idle = !req_valid && (live_beats == '0) && (stale_beats == '0);

  // hv_mif reports the error flag to hv_cmd, and bursts are tracked by count
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rsp;
  assign unused_rsp = mif_bsf_rd_rsp.error ^ mif_bsf_rd_rsp.last;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
