module hv_mif_rd
  import hv_pkg::*;
#(
    parameter int unsigned AXI_DW = 128,
    parameter int unsigned MAX_OUT = 16,
    parameter int unsigned MCF_MAX_OUT = 32,
    localparam int unsigned COUNT_W = $clog2(((MCF_MAX_OUT > MAX_OUT) ? MCF_MAX_OUT : MAX_OUT) + 1)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         drain,
    // clients
    input  logic       [NUM_RD_CLIENTS-1:0]              cli_mif_rd_req_valid,
    output logic       [NUM_RD_CLIENTS-1:0]              mif_cli_rd_req_ready,
    input  mem_req_t   [NUM_RD_CLIENTS-1:0]              cli_mif_rd_req,
    output logic       [NUM_RD_CLIENTS-1:0]              mif_cli_rd_rsp_valid,
    output mem_rdata_t [NUM_RD_CLIENTS-1:0]              mif_cli_rd_rsp,
    output logic       [NUM_RD_CLIENTS-1:0]              mif_cmd_rd_error,
    output logic       [NUM_RD_CLIENTS-1:0][COUNT_W-1:0] rd_count,
    // axi read channels
    output logic       [      AXI_ID_W-1:0]              arid,
    output logic       [        ADDR_W-1:0]              araddr,
    output logic       [         LEN_W-1:0]              arlen,
    output logic       [               2:0]              arsize,
    output logic       [               1:0]              arburst,
    output logic                                         arlock,
    output logic       [               3:0]              arcache,
    output logic       [               2:0]              arprot,
    output logic       [               3:0]              arqos,
    output logic                                         arvalid,
    input  logic                                         arready,
    input  logic       [      AXI_ID_W-1:0]              rid,
    input  logic       [        AXI_DW-1:0]              rdata,
    input  logic       [               1:0]              rresp,
    input  logic                                         rlast,
    input  logic                                         rvalid,
    output logic                                         rready
);

  localparam int unsigned CLI_W = $clog2(NUM_RD_CLIENTS);
  localparam logic [NUM_RD_CLIENTS-1:0] HIGH_CLIENTS = NUM_RD_CLIENTS'((1 << RD_BSF) | (1 << RD_MCF));
  localparam int unsigned AR_W = AXI_ID_W + ADDR_W + LEN_W;
  localparam logic [2:0] BEAT_SIZE = (AXI_DW == 128) ? 3'd4 : 3'd3;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [LEN_W-1:0]    len;
  } ar_entry_t;

  logic       [NUM_RD_CLIENTS-1:0] eligible;
  logic       [NUM_RD_CLIENTS-1:0] grant;
  logic       [         CLI_W-1:0] grant_idx;
  logic                            grant_any;
  logic                            ar_in_ready;
  logic                            accept;
  mem_req_t                        grant_req;
  ar_entry_t                       ar_in;
  ar_entry_t                       ar_out;
  logic                            ar_out_valid;
  // the slice occupancy is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [               1:0] ar_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                            r_valid_s1;
  logic       [      AXI_ID_W-1:0] r_id_s1;
  logic       [        AXI_DW-1:0] r_data_s1;
  logic                            r_error_s1;
  logic                            r_last_s1;

  logic                            beat_valid_s2;
  logic       [        DATA_W-1:0] beat_data_s2;
  logic                            beat_error_s2;
  logic       [NUM_RD_CLIENTS-1:0] beat_hit_s2;

  logic       [NUM_RD_CLIENTS-1:0] rsp_valid_q;
  mem_rdata_t                      rsp_q;

  // arbitration
  always_comb begin
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      eligible[c] = cli_mif_rd_req_valid[c] && !drain &&
          (rd_count[c] != COUNT_W'((c == RD_MCF) ? MCF_MAX_OUT : MAX_OUT));
    end
  end

  hv_mif_arb #(
      .NUM (NUM_RD_CLIENTS),
      .HIGH(HIGH_CLIENTS)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (eligible),
      .take     (ar_in_ready),
      .grant    (grant),
      .grant_idx(grant_idx),
      .grant_any(grant_any)
  );

  assign accept = grant_any && ar_in_ready;
  assign mif_cli_rd_req_ready = ar_in_ready ? grant : '0;
  assign grant_req = cli_mif_rd_req[grant_idx];

  // axi len, doubled on the narrow bus
  always_comb begin
    ar_in.id   = AXI_ID_W'(grant_idx);
    ar_in.addr = grant_req.addr;
    if (AXI_DW == DATA_W) begin
      ar_in.len = grant_req.len;
    end else begin
      ar_in.len = {grant_req.len[LEN_W-2:0], 1'b1};
    end
  end

  // ar slice
  hv_fifo #(
      .WIDTH(AR_W),
      .DEPTH(2)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (accept),
      .in_ready (ar_in_ready),
      .in_data  (ar_in),
      .out_valid(ar_out_valid),
      .out_ready(arready),
      .out_data (ar_out),
      .count    (ar_count)
  );

  assign arvalid = ar_out_valid;
  assign arid = ar_out.id;
  assign araddr = ar_out.addr;
  assign arlen = ar_out.len;
  assign arsize = BEAT_SIZE;
  assign arburst = 2'b01;
  assign arlock = 1'b0;
  assign arcache = 4'b0011;
  assign arprot = 3'b000;
  assign arqos = 4'b0000;
  assign rready = 1'b1;

  // r input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_s1 <= 1'b0;
    end else begin
      r_valid_s1 <= rvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (rvalid) begin
      r_id_s1 <= rid;
      r_data_s1 <= rdata;
      r_error_s1 <= (rresp != RESP_OKAY);
      r_last_s1 <= rlast;
    end
  end

  // beat assembly
  if (AXI_DW == DATA_W) begin : g_wide
    assign beat_valid_s2 = r_valid_s1;
    assign beat_data_s2  = r_data_s1;
    assign beat_error_s2 = r_error_s1;
  end else begin : g_narrow
    logic [NUM_RD_CLIENTS-1:0]             half_q;
    logic [NUM_RD_CLIENTS-1:0][AXI_DW-1:0] low_q;
    logic [NUM_RD_CLIENTS-1:0]             low_error_q;
    logic [        AXI_DW-1:0]             low_sel;
    logic                                  low_error_sel;
    logic                                  high_beat;

    always_comb begin
      low_sel = '0;
      low_error_sel = 1'b0;
      high_beat = 1'b0;
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        if (r_id_s1 == AXI_ID_W'(c)) begin
          low_sel = low_q[c];
          low_error_sel = low_error_q[c];
          high_beat = half_q[c];
        end
      end
    end

    // low half first, pairs kept per id because ids interleave
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        half_q <= '0;
      end else if (r_valid_s1) begin
        for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
          if (r_id_s1 == AXI_ID_W'(c)) begin
            half_q[c] <= !half_q[c];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        if (r_valid_s1 && !half_q[c] && (r_id_s1 == AXI_ID_W'(c))) begin
          low_q[c] <= r_data_s1;
          low_error_q[c] <= r_error_s1;
        end
      end
    end

    assign beat_valid_s2 = r_valid_s1 && high_beat;
    assign beat_data_s2  = {r_data_s1, low_sel};
    assign beat_error_s2 = r_error_s1 || low_error_sel;
  end

  always_comb begin
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      beat_hit_s2[c] = beat_valid_s2 && (r_id_s1 == AXI_ID_W'(c));
    end
  end

  // response registers, one data register shared by every client
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= '0;
      mif_cmd_rd_error <= '0;
    end else begin
      rsp_valid_q <= beat_hit_s2;
      mif_cmd_rd_error <= beat_error_s2 ? beat_hit_s2 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_s2) begin
      rsp_q.data  <= beat_data_s2;
      rsp_q.last  <= r_last_s1;
      rsp_q.error <= beat_error_s2;
    end
  end

  assign mif_cli_rd_rsp_valid = rsp_valid_q;
  always_comb begin
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      mif_cli_rd_rsp[c] = rsp_q;
    end
  end

  // bursts outstanding per id, from acceptance to the last beat handed over
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_count <= '0;
    end else begin
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        if ((accept && grant[c]) && !(rsp_valid_q[c] && rsp_q.last)) begin
          rd_count[c] <= rd_count[c] + 1'b1;
        end else if (!(accept && grant[c]) && (rsp_valid_q[c] && rsp_q.last)) begin
          rd_count[c] <= rd_count[c] - 1'b1;
        end
      end
    end
  end

endmodule
