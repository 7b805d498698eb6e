module hv_mif_wr
  import hv_pkg::*;
#(
    parameter  int unsigned AXI_DW  = 128,
    parameter  int unsigned MAX_OUT = 8,
    localparam int unsigned AXI_SW  = AXI_DW / 8,
    localparam int unsigned COUNT_W = $clog2(MAX_OUT + 1)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         drain,
    input  fence_cfg_t                                   fence_cfg,
    // clients
    input  logic       [NUM_WR_CLIENTS-1:0]              cli_mif_wr_req_valid,
    output logic       [NUM_WR_CLIENTS-1:0]              mif_cli_wr_req_ready,
    input  mem_req_t   [NUM_WR_CLIENTS-1:0]              cli_mif_wr_req,
    input  logic       [NUM_WR_CLIENTS-1:0]              cli_mif_wr_data_valid,
    output logic       [NUM_WR_CLIENTS-1:0]              mif_cli_wr_data_ready,
    input  mem_wdata_t [NUM_WR_CLIENTS-1:0]              cli_mif_wr_data,
    output logic       [NUM_WR_CLIENTS-1:0]              mif_cli_wr_rsp_valid,
    output logic       [NUM_WR_CLIENTS-1:0]              mif_cli_wr_rsp_error,
    output logic                                         mif_cmd_wr_error,
    output logic                                         mif_cmd_fence_error,
    output logic       [NUM_WR_CLIENTS-1:0][COUNT_W-1:0] wr_count,
    // axi write channels
    output logic       [      AXI_ID_W-1:0]              awid,
    output logic       [        ADDR_W-1:0]              awaddr,
    output logic       [         LEN_W-1:0]              awlen,
    output logic       [               2:0]              awsize,
    output logic       [               1:0]              awburst,
    output logic                                         awlock,
    output logic       [               3:0]              awcache,
    output logic       [               2:0]              awprot,
    output logic       [               3:0]              awqos,
    output logic                                         awvalid,
    input  logic                                         awready,
    output logic       [        AXI_DW-1:0]              wdata,
    output logic       [        AXI_SW-1:0]              wstrb,
    output logic                                         wlast,
    output logic                                         wvalid,
    input  logic                                         wready,
    input  logic       [      AXI_ID_W-1:0]              bid,
    input  logic       [               1:0]              bresp,
    input  logic                                         bvalid,
    output logic                                         bready
);

  localparam int unsigned CLI_W = $clog2(NUM_WR_CLIENTS);
  localparam logic [NUM_WR_CLIENTS-1:0] HIGH_CLIENTS = NUM_WR_CLIENTS'(1 << WR_NBR);
  localparam int unsigned AW_W = AXI_ID_W + ADDR_W + LEN_W;
  localparam int unsigned ORDER_W = CLI_W + LEN_W + 1;
  localparam int unsigned WBEAT_W = DATA_W + STRB_W + 1;
  localparam logic [2:0] BEAT_SIZE = (AXI_DW == 128) ? 3'd4 : 3'd3;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int unsigned ORDER_DEPTH = 4;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [LEN_W-1:0]    len;
  } aw_entry_t;

  typedef struct packed {
    logic [CLI_W-1:0] client;
    logic [LEN_W-1:0] len;
    logic             suppress;
  } order_entry_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } wbeat_t;

  // request pipeline
  logic         [       NUM_WR_CLIENTS-1:0] eligible;
  logic         [       NUM_WR_CLIENTS-1:0] grant;
  logic         [                CLI_W-1:0] grant_idx;
  logic                                     grant_any;
  logic                                     accept;
  mem_req_t                                 grant_req;

  logic                                     valid_s1;
  logic         [                CLI_W-1:0] client_s1;
  mem_req_t                                 req_s1;
  logic                                     valid_s2;
  logic         [                CLI_W-1:0] client_s2;
  mem_req_t                                 req_s2;
  logic         [                 ADDR_W:0] end_s2;
  logic                                     valid_s3;
  logic         [                CLI_W-1:0] client_s3;
  mem_req_t                                 req_s3;
  logic         [              NUM_DPB+1:0] hit_s3;
  logic                                     allowed_s3;
  logic                                     advance_s3;
  logic                                     ready_s1;
  logic                                     ready_s2;
  logic                                     ready_s3;

  // address and data queues
  aw_entry_t                                aw_in;
  aw_entry_t                                aw_out;
  logic                                     aw_in_ready;
  logic                                     aw_out_valid;
  // fifo occupancy outputs are not needed, the burst counters bound every queue
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [                      1:0] aw_count;
  logic         [                      1:0] wbeat_count;
  logic         [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */
  order_entry_t                             order_in;
  order_entry_t                             order_out;
  logic                                     order_in_ready;
  logic                                     order_out_valid;
  logic                                     order_pop;

  logic         [                LEN_W-1:0] beat_count;
  logic                                     beat_take;
  logic                                     beat_last;
  // the client's last flag is redundant, beats are counted against len
  /* verilator lint_off UNUSEDSIGNAL */
  mem_wdata_t                               beat_sel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     beat_sel_valid;
  wbeat_t                                   wbeat_in;
  wbeat_t                                   wbeat_out;
  logic                                     wbeat_in_ready;
  logic                                     wbeat_out_valid;
  logic                                     wbeat_pop;

  // responses
  logic                                     b_valid_s1;
  logic         [             AXI_ID_W-1:0] b_id_s1;
  logic                                     b_error_s1;
  logic         [       NUM_WR_CLIENTS-1:0] tag_push;
  logic         [       NUM_WR_CLIENTS-1:0] tag_valid;
  logic         [       NUM_WR_CLIENTS-1:0] tag_suppress;
  logic         [       NUM_WR_CLIENTS-1:0] tag_pop;
  logic         [       NUM_WR_CLIENTS-1:0] bq_push;
  logic         [       NUM_WR_CLIENTS-1:0] bq_valid;
  logic         [       NUM_WR_CLIENTS-1:0] bq_error;
  logic         [       NUM_WR_CLIENTS-1:0] bq_pop;
  logic         [       NUM_WR_CLIENTS-1:0] rsp_valid_q;
  logic         [       NUM_WR_CLIENTS-1:0] rsp_error_q;

  // arbitration
  always_comb begin
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      eligible[c] = cli_mif_wr_req_valid[c] && !drain && (wr_count[c] != COUNT_W'(MAX_OUT));
    end
  end

  hv_mif_arb #(
      .NUM (NUM_WR_CLIENTS),
      .HIGH(HIGH_CLIENTS)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (eligible),
      .take     (ready_s1),
      .grant    (grant),
      .grant_idx(grant_idx),
      .grant_any(grant_any)
  );

  assign accept = grant_any && ready_s1;
  assign mif_cli_wr_req_ready = ready_s1 ? grant : '0;
  assign grant_req = cli_mif_wr_req[grant_idx];

  // stall chain
  assign ready_s3 = !valid_s3 || advance_s3;
  assign ready_s2 = !valid_s2 || ready_s3;
  assign ready_s1 = !valid_s1 || ready_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      if (ready_s1) begin
        valid_s1 <= accept;
      end
      if (ready_s2) begin
        valid_s2 <= valid_s1;
      end
      if (ready_s3) begin
        valid_s3 <= valid_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ready_s1 && accept) begin
      client_s1 <= grant_idx;
      req_s1 <= grant_req;
    end
    if (ready_s2 && valid_s1) begin
      client_s2 <= client_s1;
      req_s2 <= req_s1;
      end_s2 <= {1'b0, req_s1.addr} + {(ADDR_W - LEN_W - 4)'(0), (LEN_W + 1)'(req_s1.len) + 1'b1, 4'b0000};
    end
    if (ready_s3 && valid_s2) begin
      client_s3 <= client_s2;
      req_s3 <= req_s2;
    end
  end

  // write fence
  hv_mif_fence u_fence (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (fence_cfg),
      .advance(ready_s3 && valid_s2),
      .addr_s2(req_s2.addr),
      .end_s2 (end_s2),
      .hit_s3 (hit_s3)
  );

  assign allowed_s3 = (hit_s3 != '0);
  assign advance_s3 = valid_s3 && order_in_ready && (aw_in_ready || !allowed_s3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mif_cmd_fence_error <= 1'b0;
    end else begin
      mif_cmd_fence_error <= advance_s3 && !allowed_s3;
    end
  end

  // aw slice
  always_comb begin
    aw_in.id   = AXI_ID_W'(client_s3);
    aw_in.addr = req_s3.addr;
    if (AXI_DW == DATA_W) begin
      aw_in.len = req_s3.len;
    end else begin
      aw_in.len = {req_s3.len[LEN_W-2:0], 1'b1};
    end
  end

  hv_fifo #(
      .WIDTH(AW_W),
      .DEPTH(2)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (advance_s3 && allowed_s3),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(aw_out_valid),
      .out_ready(awready),
      .out_data (aw_out),
      .count    (aw_count)
  );

  assign awvalid = aw_out_valid;
  assign awid = aw_out.id;
  assign awaddr = aw_out.addr;
  assign awlen = aw_out.len;
  assign awsize = BEAT_SIZE;
  assign awburst = 2'b01;
  assign awlock = 1'b0;
  assign awcache = 4'b0011;
  assign awprot = 3'b000;
  assign awqos = 4'b0000;

  // w order, suppressed bursts included so their data is drained
  assign order_in.client = client_s3;
  assign order_in.len = req_s3.len;
  assign order_in.suppress = !allowed_s3;

  hv_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (advance_s3),
      .in_ready (order_in_ready),
      .in_data  (order_in),
      .out_valid(order_out_valid),
      .out_ready(order_pop),
      .out_data (order_out),
      .count    (order_count)
  );

  // client data mux
  always_comb begin
    beat_sel = cli_mif_wr_data[order_out.client];
    beat_sel_valid = cli_mif_wr_data_valid[order_out.client];
  end

  assign beat_take = order_out_valid && beat_sel_valid && (order_out.suppress || wbeat_in_ready);
  assign beat_last = (beat_count == order_out.len);
  assign order_pop = beat_take && beat_last;

  always_comb begin
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      mif_cli_wr_data_ready[c] = order_out_valid && (order_out.client == CLI_W'(c))
          && (order_out.suppress || wbeat_in_ready);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count <= '0;
    end else if (beat_take) begin
      beat_count <= beat_last ? '0 : beat_count + 1'b1;
    end
  end

  assign wbeat_in.data = beat_sel.data;
  assign wbeat_in.strb = beat_sel.strb;
  assign wbeat_in.last = beat_last;

  hv_fifo #(
      .WIDTH(WBEAT_W),
      .DEPTH(2)
  ) u_wbeat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (beat_take && !order_out.suppress),
      .in_ready (wbeat_in_ready),
      .in_data  (wbeat_in),
      .out_valid(wbeat_out_valid),
      .out_ready(wbeat_pop),
      .out_data (wbeat_out),
      .count    (wbeat_count)
  );

  // w channel, low half first on the narrow bus
  if (AXI_DW == DATA_W) begin : g_wide
    assign wvalid = wbeat_out_valid;
    assign wdata = wbeat_out.data;
    assign wstrb = wbeat_out.strb;
    // the beat fifo has no reset, so wlast is gated to be known while no beat is offered
    assign wlast = wbeat_out_valid && wbeat_out.last;
    assign wbeat_pop = wready;
  end else begin : g_narrow
    logic high_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        high_q <= 1'b0;
      end else if (wbeat_out_valid && wready) begin
        high_q <= !high_q;
      end
    end

    assign wvalid = wbeat_out_valid;
    assign wdata = high_q ? wbeat_out.data[DATA_W-1:AXI_DW] : wbeat_out.data[AXI_DW-1:0];
    assign wstrb = high_q ? wbeat_out.strb[STRB_W-1:AXI_SW] : wbeat_out.strb[AXI_SW-1:0];
    assign wlast = wbeat_out.last && high_q;
    assign wbeat_pop = wready && high_q;
  end

  assign bready = 1'b1;

  // b input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_s1 <= 1'b0;
    end else begin
      b_valid_s1 <= bvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (bvalid) begin
      b_id_s1 <= bid;
      b_error_s1 <= (bresp != RESP_OKAY);
    end
  end

  assign mif_cmd_wr_error = b_valid_s1 && b_error_s1;

  // per client, the order of burst ends and the b responses not yet handed over
  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_client
    // both queues hold at most the bursts the counter admits
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(MAX_OUT+1)-1:0] tag_count;
    logic [$clog2(MAX_OUT+1)-1:0] bq_count;
    logic                         tag_in_ready;
    logic                         bq_in_ready;
    /* verilator lint_on UNUSEDSIGNAL */

    assign tag_push[c] = order_pop && (order_out.client == CLI_W'(c));
    assign bq_push[c]  = b_valid_s1 && (b_id_s1 == AXI_ID_W'(c));

    hv_fifo #(
        .WIDTH(1),
        .DEPTH(MAX_OUT)
    ) u_tag_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (1'b0),
        .in_valid (tag_push[c]),
        .in_ready (tag_in_ready),
        .in_data  (order_out.suppress),
        .out_valid(tag_valid[c]),
        .out_ready(tag_pop[c]),
        .out_data (tag_suppress[c]),
        .count    (tag_count)
    );

    hv_fifo #(
        .WIDTH(1),
        .DEPTH(MAX_OUT)
    ) u_b_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (1'b0),
        .in_valid (bq_push[c]),
        .in_ready (bq_in_ready),
        .in_data  (b_error_s1),
        .out_valid(bq_valid[c]),
        .out_ready(bq_pop[c]),
        .out_data (bq_error[c]),
        .count    (bq_count)
    );

    assign tag_pop[c] = tag_valid[c] && (tag_suppress[c] || bq_valid[c]);
    assign bq_pop[c]  = tag_valid[c] && !tag_suppress[c] && bq_valid[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_valid_q[c] <= 1'b0;
        rsp_error_q[c] <= 1'b0;
      end else begin
        rsp_valid_q[c] <= tag_pop[c];
        rsp_error_q[c] <= tag_pop[c] && (tag_suppress[c] || bq_error[c]);
      end
    end

    // bursts outstanding, from acceptance to the response handed over
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_count[c] <= '0;
      end else if ((accept && grant[c]) && !rsp_valid_q[c]) begin
        wr_count[c] <= wr_count[c] + 1'b1;
      end else if (!(accept && grant[c]) && rsp_valid_q[c]) begin
        wr_count[c] <= wr_count[c] - 1'b1;
      end
    end
  end

  assign mif_cli_wr_rsp_valid = rsp_valid_q;
  assign mif_cli_wr_rsp_error = rsp_error_q;

endmodule
