module hv_mif
  import hv_pkg::*;
#(
    parameter  int unsigned AXI_DW = 128,
    localparam int unsigned AXI_SW = AXI_DW / 8
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            cmd_mif_drain,
    input  fence_cfg_t                      cmd_fence_cfg,
    // read clients
    input  logic       [NUM_RD_CLIENTS-1:0] cli_mif_rd_req_valid,
    output logic       [NUM_RD_CLIENTS-1:0] mif_cli_rd_req_ready,
    input  mem_req_t   [NUM_RD_CLIENTS-1:0] cli_mif_rd_req,
    output logic       [NUM_RD_CLIENTS-1:0] mif_cli_rd_rsp_valid,
    output mem_rdata_t [NUM_RD_CLIENTS-1:0] mif_cli_rd_rsp,
    // write clients
    input  logic       [NUM_WR_CLIENTS-1:0] cli_mif_wr_req_valid,
    output logic       [NUM_WR_CLIENTS-1:0] mif_cli_wr_req_ready,
    input  mem_req_t   [NUM_WR_CLIENTS-1:0] cli_mif_wr_req,
    input  logic       [NUM_WR_CLIENTS-1:0] cli_mif_wr_data_valid,
    output logic       [NUM_WR_CLIENTS-1:0] mif_cli_wr_data_ready,
    input  mem_wdata_t [NUM_WR_CLIENTS-1:0] cli_mif_wr_data,
    output logic       [NUM_WR_CLIENTS-1:0] mif_cli_wr_rsp_valid,
    output logic       [NUM_WR_CLIENTS-1:0] mif_cli_wr_rsp_error,
    // status
    output logic       [NUM_RD_CLIENTS-1:0] mif_cmd_rd_error,
    output logic                            mif_cmd_wr_error,
    output logic                            mif_cmd_fence_error,
    output logic                            mif_cmd_idle,
    // axi4 master
    output logic       [      AXI_ID_W-1:0] awid,
    output logic       [        ADDR_W-1:0] awaddr,
    output logic       [         LEN_W-1:0] awlen,
    output logic       [               2:0] awsize,
    output logic       [               1:0] awburst,
    output logic                            awlock,
    output logic       [               3:0] awcache,
    output logic       [               2:0] awprot,
    output logic       [               3:0] awqos,
    output logic                            awvalid,
    input  logic                            awready,
    output logic       [        AXI_DW-1:0] wdata,
    output logic       [        AXI_SW-1:0] wstrb,
    output logic                            wlast,
    output logic                            wvalid,
    input  logic                            wready,
    input  logic       [      AXI_ID_W-1:0] bid,
    input  logic       [               1:0] bresp,
    input  logic                            bvalid,
    output logic                            bready,
    output logic       [      AXI_ID_W-1:0] arid,
    output logic       [        ADDR_W-1:0] araddr,
    output logic       [         LEN_W-1:0] arlen,
    output logic       [               2:0] arsize,
    output logic       [               1:0] arburst,
    output logic                            arlock,
    output logic       [               3:0] arcache,
    output logic       [               2:0] arprot,
    output logic       [               3:0] arqos,
    output logic                            arvalid,
    input  logic                            arready,
    input  logic       [      AXI_ID_W-1:0] rid,
    input  logic       [        AXI_DW-1:0] rdata,
    input  logic       [               1:0] rresp,
    input  logic                            rlast,
    input  logic                            rvalid,
    output logic                            rready
);

  // the reference cache tracks 32 fills, every other client 16 reads or 8 writes
  localparam int unsigned RD_MAX_OUT = 16;
  localparam int unsigned RD_MCF_MAX_OUT = 32;
  localparam int unsigned WR_MAX_OUT = 8;
  localparam int unsigned RD_COUNT_W = $clog2(RD_MCF_MAX_OUT + 1);
  localparam int unsigned WR_COUNT_W = $clog2(WR_MAX_OUT + 1);

  logic [NUM_RD_CLIENTS-1:0][RD_COUNT_W-1:0] rd_count;
  logic [NUM_WR_CLIENTS-1:0][WR_COUNT_W-1:0] wr_count;

  hv_mif_rd #(
      .AXI_DW     (AXI_DW),
      .MAX_OUT    (RD_MAX_OUT),
      .MCF_MAX_OUT(RD_MCF_MAX_OUT)
  ) u_rd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .drain               (cmd_mif_drain),
      .cli_mif_rd_req_valid(cli_mif_rd_req_valid),
      .mif_cli_rd_req_ready(mif_cli_rd_req_ready),
      .cli_mif_rd_req      (cli_mif_rd_req),
      .mif_cli_rd_rsp_valid(mif_cli_rd_rsp_valid),
      .mif_cli_rd_rsp      (mif_cli_rd_rsp),
      .mif_cmd_rd_error    (mif_cmd_rd_error),
      .rd_count            (rd_count),
      .arid                (arid),
      .araddr              (araddr),
      .arlen               (arlen),
      .arsize              (arsize),
      .arburst             (arburst),
      .arlock              (arlock),
      .arcache             (arcache),
      .arprot              (arprot),
      .arqos               (arqos),
      .arvalid             (arvalid),
      .arready             (arready),
      .rid                 (rid),
      .rdata               (rdata),
      .rresp               (rresp),
      .rlast               (rlast),
      .rvalid              (rvalid),
      .rready              (rready)
  );

  hv_mif_wr #(
      .AXI_DW (AXI_DW),
      .MAX_OUT(WR_MAX_OUT)
  ) u_wr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .drain                (cmd_mif_drain),
      .fence_cfg            (cmd_fence_cfg),
      .cli_mif_wr_req_valid (cli_mif_wr_req_valid),
      .mif_cli_wr_req_ready (mif_cli_wr_req_ready),
      .cli_mif_wr_req       (cli_mif_wr_req),
      .cli_mif_wr_data_valid(cli_mif_wr_data_valid),
      .mif_cli_wr_data_ready(mif_cli_wr_data_ready),
      .cli_mif_wr_data      (cli_mif_wr_data),
      .mif_cli_wr_rsp_valid (mif_cli_wr_rsp_valid),
      .mif_cli_wr_rsp_error (mif_cli_wr_rsp_error),
      .mif_cmd_wr_error     (mif_cmd_wr_error),
      .mif_cmd_fence_error  (mif_cmd_fence_error),
      .wr_count             (wr_count),
      .awid                 (awid),
      .awaddr               (awaddr),
      .awlen                (awlen),
      .awsize               (awsize),
      .awburst              (awburst),
      .awlock               (awlock),
      .awcache              (awcache),
      .awprot               (awprot),
      .awqos                (awqos),
      .awvalid              (awvalid),
      .awready              (awready),
      .wdata                (wdata),
      .wstrb                (wstrb),
      .wlast                (wlast),
      .wvalid               (wvalid),
      .wready               (wready),
      .bid                  (bid),
      .bresp                (bresp),
      .bvalid               (bvalid),
      .bready               (bready)
  );

  // every burst is counted from acceptance to its last response, so zero
  // counts cover queued, partly sent and outstanding bursts alike
  assign mif_cmd_idle = (rd_count == '0) && (wr_count == '0);

endmodule
