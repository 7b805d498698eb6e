module hv_nbr_port
  import hv_pkg::*;
#(
    parameter int unsigned NUM_CLASSES = 4,
    parameter int unsigned MERGE_W = 3,
    localparam int unsigned CLS_W = $clog2(NUM_CLASSES)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      clear,
    // class reads
    input  logic       [NUM_CLASSES-1:0]              rd_valid,
    output logic       [NUM_CLASSES-1:0]              rd_ready,
    input  mem_req_t   [NUM_CLASSES-1:0]              rd_req,
    output logic       [NUM_CLASSES-1:0]              rd_beat_valid,
    // class writes
    input  logic       [NUM_CLASSES-1:0]              wr_valid,
    output logic       [NUM_CLASSES-1:0]              wr_ready,
    input  mem_req_t   [NUM_CLASSES-1:0]              wr_req,
    input  logic       [NUM_CLASSES-1:0][MERGE_W-1:0] wr_chunks,
    input  logic       [NUM_CLASSES-1:0]              wd_valid,
    output logic       [NUM_CLASSES-1:0]              wd_ready,
    input  logic       [NUM_CLASSES-1:0][ DATA_W-1:0] wd_data,
    output logic       [NUM_CLASSES-1:0]              done_valid,
    output logic       [    MERGE_W-1:0]              done_chunks,
    // row scratch reads
    output logic                                      nbr_mif_rd_req_valid,
    input  logic                                      mif_nbr_rd_req_ready,
    output mem_req_t                                  nbr_mif_rd_req,
    input  logic                                      mif_nbr_rd_rsp_valid,
    input  logic                                      mif_nbr_rd_rsp_last,
    // row scratch writes
    output logic                                      nbr_mif_wr_req_valid,
    input  logic                                      mif_nbr_wr_req_ready,
    output mem_req_t                                  nbr_mif_wr_req,
    output logic                                      nbr_mif_wr_data_valid,
    input  logic                                      mif_nbr_wr_data_ready,
    output mem_wdata_t                                nbr_mif_wr_data,
    input  logic                                      mif_nbr_wr_rsp_valid,
    output logic                                      idle
);

  localparam int unsigned TAG_DEPTH = 8;
  localparam int unsigned OUT_W = 5;

  typedef struct packed {
    logic [CLS_W-1:0] cls;
    logic [LEN_W-1:0] len;
  } worder_t;

  typedef struct packed {
    logic [CLS_W-1:0]   cls;
    logic [MERGE_W-1:0] chunks;
  } btag_t;

  // reads: one request register toward hv_mif and the class of every burst in flight
  logic [        NUM_CLASSES-1:0] rd_grant;
  logic [              CLS_W-1:0] rd_grant_idx;
  logic                           rd_grant_any;
  logic                           rd_take;
  logic                           rd_out_valid;
  logic                           rd_tag_ready;
  logic                           rd_tag_valid;
  logic [              CLS_W-1:0] rd_tag_head;
  logic                           rd_rsp_last;
  logic                           rd_rsp_live;
  logic [              OUT_W-1:0] rd_outstanding;
  // tag occupancy is bounded by the request take condition
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(TAG_DEPTH+1)-1:0] rd_tag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hv_mif_arb #(
      .NUM (NUM_CLASSES),
      .HIGH('0)
  ) u_rd_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (rd_valid),
      .take     (rd_take),
      .grant    (rd_grant),
      .grant_idx(rd_grant_idx),
      .grant_any(rd_grant_any)
  );

  assign rd_take  = (!rd_out_valid || mif_nbr_rd_req_ready) && rd_tag_ready && !clear;
  assign rd_ready = rd_take ? rd_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out_valid <= 1'b0;
    end else if (clear) begin
      rd_out_valid <= 1'b0;
    end else if (rd_take) begin
      rd_out_valid <= rd_grant_any;
    end else if (mif_nbr_rd_req_ready) begin
      rd_out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_take && rd_grant_any) begin
      nbr_mif_rd_req <= rd_req[rd_grant_idx];
    end
  end

  assign nbr_mif_rd_req_valid = rd_out_valid;

  hv_fifo #(
      .WIDTH(CLS_W),
      .DEPTH(TAG_DEPTH)
  ) u_rd_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (rd_take && rd_grant_any),
      .in_ready (rd_tag_ready),
      .in_data  (rd_grant_idx),
      .out_valid(rd_tag_valid),
      .out_ready(rd_rsp_live && rd_rsp_last),
      .out_data (rd_tag_head),
      .count    (rd_tag_count)
  );

  // hv_mif drains before a clear, and a response that still came after it
  // would find no tag and be dropped
  assign rd_rsp_last = mif_nbr_rd_rsp_valid && mif_nbr_rd_rsp_last;
  assign rd_rsp_live = mif_nbr_rd_rsp_valid && rd_tag_valid;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      rd_beat_valid[c] = rd_rsp_live && (rd_tag_head == CLS_W'(c));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_outstanding <= '0;
    end else begin
      rd_outstanding <= rd_outstanding + OUT_W'(nbr_mif_rd_req_valid && mif_nbr_rd_req_ready)
          - OUT_W'(rd_rsp_last);
    end
  end

  // writes: request register, data order and response tags
  logic    [        NUM_CLASSES-1:0] wr_grant;
  logic    [              CLS_W-1:0] wr_grant_idx;
  logic                              wr_grant_any;
  logic                              wr_take;
  logic                              wr_out_valid;
  logic                              worder_ready;
  logic                              worder_valid;
  worder_t                           worder_in;
  worder_t                           worder_head;
  logic                              btag_ready;
  logic                              btag_valid;
  btag_t                             btag_in;
  btag_t                             btag_head;
  logic    [              LEN_W-1:0] wbeat;
  logic                              wbeat_take;
  logic                              wbeat_last;
  logic                              wr_rsp_live;
  logic    [              OUT_W-1:0] wr_outstanding;
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [$clog2(TAG_DEPTH+1)-1:0] worder_count;
  logic    [$clog2(TAG_DEPTH+1)-1:0] btag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hv_mif_arb #(
      .NUM (NUM_CLASSES),
      .HIGH('0)
  ) u_wr_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (wr_valid),
      .take     (wr_take),
      .grant    (wr_grant),
      .grant_idx(wr_grant_idx),
      .grant_any(wr_grant_any)
  );

  assign wr_take  = (!wr_out_valid || mif_nbr_wr_req_ready) && worder_ready && btag_ready && !clear;
  assign wr_ready = wr_take ? wr_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_out_valid <= 1'b0;
    end else if (clear) begin
      wr_out_valid <= 1'b0;
    end else if (wr_take) begin
      wr_out_valid <= wr_grant_any;
    end else if (mif_nbr_wr_req_ready) begin
      wr_out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_take && wr_grant_any) begin
      nbr_mif_wr_req <= wr_req[wr_grant_idx];
    end
  end

  assign nbr_mif_wr_req_valid = wr_out_valid;

  assign worder_in.cls = wr_grant_idx;
  assign worder_in.len = wr_req[wr_grant_idx].len;
  assign btag_in.cls = wr_grant_idx;
  assign btag_in.chunks = wr_chunks[wr_grant_idx];

  hv_fifo #(
      .WIDTH($bits(worder_t)),
      .DEPTH(TAG_DEPTH)
  ) u_worder (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (wr_take && wr_grant_any),
      .in_ready (worder_ready),
      .in_data  (worder_in),
      .out_valid(worder_valid),
      .out_ready(wbeat_take && wbeat_last),
      .out_data (worder_head),
      .count    (worder_count)
  );

  hv_fifo #(
      .WIDTH($bits(btag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_btag (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (wr_take && wr_grant_any),
      .in_ready (btag_ready),
      .in_data  (btag_in),
      .out_valid(btag_valid),
      .out_ready(wr_rsp_live),
      .out_data (btag_head),
      .count    (btag_count)
  );

  // write data of the oldest burst, from its class
  assign nbr_mif_wr_data_valid = worder_valid && wd_valid[worder_head.cls];
  assign nbr_mif_wr_data.data = wd_data[worder_head.cls];
  assign nbr_mif_wr_data.strb = '1;
  assign nbr_mif_wr_data.last = wbeat_last;
  assign wbeat_take = nbr_mif_wr_data_valid && mif_nbr_wr_data_ready;
  assign wbeat_last = (wbeat == worder_head.len);

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      wd_ready[c] = worder_valid && (worder_head.cls == CLS_W'(c)) && mif_nbr_wr_data_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbeat <= '0;
    end else if (clear) begin
      wbeat <= '0;
    end else if (wbeat_take) begin
      wbeat <= wbeat_last ? '0 : wbeat + 1'b1;
    end
  end

  assign wr_rsp_live = mif_nbr_wr_rsp_valid && btag_valid;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      done_valid[c] = wr_rsp_live && (btag_head.cls == CLS_W'(c));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_outstanding <= '0;
    end else begin
      wr_outstanding <= wr_outstanding + OUT_W'(nbr_mif_wr_req_valid && mif_nbr_wr_req_ready)
          - OUT_W'(mif_nbr_wr_rsp_valid);
    end
  end

  assign done_chunks = btag_head.chunks;
  assign idle = !rd_out_valid && !wr_out_valid && (rd_outstanding == '0) && (wr_outstanding == '0);

endmodule
