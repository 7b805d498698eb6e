// assertions sample the reset synchronously through disable iff, which is harmless
/* verilator lint_off SYNCASYNCNET */
module hv_mif_chk
  import hv_pkg::*;
#(
    parameter int unsigned RD_MAX_OUT = 16,
    parameter int unsigned RD_MCF_MAX_OUT = 32,
    parameter int unsigned WR_MAX_OUT = 8,
    localparam int unsigned RD_COUNT_W = $clog2(RD_MCF_MAX_OUT + 1),
    localparam int unsigned WR_COUNT_W = $clog2(WR_MAX_OUT + 1)
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            cmd_mif_drain,
    input logic                                            mif_cmd_idle,
    input logic       [NUM_RD_CLIENTS-1:0]                 cli_mif_rd_req_valid,
    input logic       [NUM_RD_CLIENTS-1:0]                 mif_cli_rd_req_ready,
    input mem_req_t   [NUM_RD_CLIENTS-1:0]                 cli_mif_rd_req,
    input logic       [NUM_RD_CLIENTS-1:0]                 mif_cli_rd_rsp_valid,
    input logic       [NUM_WR_CLIENTS-1:0]                 cli_mif_wr_req_valid,
    input logic       [NUM_WR_CLIENTS-1:0]                 mif_cli_wr_req_ready,
    input mem_req_t   [NUM_WR_CLIENTS-1:0]                 cli_mif_wr_req,
    input logic       [NUM_WR_CLIENTS-1:0]                 cli_mif_wr_data_valid,
    input logic       [NUM_WR_CLIENTS-1:0]                 mif_cli_wr_data_ready,
    input mem_wdata_t [NUM_WR_CLIENTS-1:0]                 cli_mif_wr_data,
    input logic       [NUM_WR_CLIENTS-1:0]                 mif_cli_wr_rsp_valid,
    input logic       [NUM_RD_CLIENTS-1:0][RD_COUNT_W-1:0] rd_count,
    input logic       [NUM_WR_CLIENTS-1:0][WR_COUNT_W-1:0] wr_count,
    input logic                                            arvalid,
    input logic                                            awvalid,
    input logic                                            wvalid
);

  function automatic logic req_ok(input mem_req_t req);
    return (req.len < LEN_W'(MAX_BURST_BEATS)) && (req.addr[3:0] == '0)
        && ((13'(req.addr[11:0]) + ((13'(req.len) + 1'b1) << 4)) <= 13'd4096);
  endfunction

  // no acceptance while draining
  a_drain_rd :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_mif_drain |-> mif_cli_rd_req_ready == '0);
  a_drain_wr :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_mif_drain |-> mif_cli_wr_req_ready == '0);

  // idle means the axi side is quiet too
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) mif_cmd_idle |-> !arvalid && !awvalid && !wvalid);

  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_rd
    // a request withdrawn during a drain is the engine reset's doing
    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        cli_mif_rd_req_valid[c] && !mif_cli_rd_req_ready[c] && !cmd_mif_drain
        |=> cli_mif_rd_req_valid[c] && $stable(
        cli_mif_rd_req[c]
    ));
    a_req_form :
    assert property (@(posedge clk) disable iff (!rst_n) cli_mif_rd_req_valid[c] |-> req_ok(
        cli_mif_rd_req[c]
    ));
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) rd_count[c] <=
        RD_COUNT_W'((c == RD_MCF) ? RD_MCF_MAX_OUT : RD_MAX_OUT));
    a_rsp_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        mif_cli_rd_rsp_valid[c] |-> rd_count[c] != '0);
  end

  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_wr
    logic [8:0] beats_owed;

    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        cli_mif_wr_req_valid[c] && !mif_cli_wr_req_ready[c] && !cmd_mif_drain
        |=> cli_mif_wr_req_valid[c] && $stable(
        cli_mif_wr_req[c]
    ));
    a_req_form :
    assert property (@(posedge clk) disable iff (!rst_n) cli_mif_wr_req_valid[c] |-> req_ok(
        cli_mif_wr_req[c]
    ));
    // data offered ahead of its request may go with the request in a drain
    a_data_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        cli_mif_wr_data_valid[c] && !mif_cli_wr_data_ready[c] && !(cmd_mif_drain && (beats_owed == '0))
        |=> cli_mif_wr_data_valid[c] && $stable(
        cli_mif_wr_data[c]
    ));
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) wr_count[c] <= WR_COUNT_W'(WR_MAX_OUT));
    a_rsp_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        mif_cli_wr_rsp_valid[c] |-> wr_count[c] != '0);

    // whole burst ready: data valid from acceptance to the last beat
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beats_owed <= '0;
      end else begin
        beats_owed <= beats_owed
            + ((cli_mif_wr_req_valid[c] && mif_cli_wr_req_ready[c]) ? 9'(cli_mif_wr_req[c].len) + 9'd1 : 9'd0)
            - ((cli_mif_wr_data_valid[c] && mif_cli_wr_data_ready[c]) ? 9'd1 : 9'd0);
      end
    end

    a_data_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        (beats_owed != '0) |-> cli_mif_wr_data_valid[c]);
    a_data_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        cli_mif_wr_data_valid[c] && mif_cli_wr_data_ready[c] |-> beats_owed != '0);
  end

endmodule

bind hv_mif hv_mif_chk #(
    .RD_MAX_OUT(RD_MAX_OUT),
    .RD_MCF_MAX_OUT(RD_MCF_MAX_OUT),
    .WR_MAX_OUT(WR_MAX_OUT)
) u_hv_mif_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cmd_mif_drain        (cmd_mif_drain),
    .mif_cmd_idle         (mif_cmd_idle),
    .cli_mif_rd_req_valid (cli_mif_rd_req_valid),
    .mif_cli_rd_req_ready (mif_cli_rd_req_ready),
    .cli_mif_rd_req       (cli_mif_rd_req),
    .mif_cli_rd_rsp_valid (mif_cli_rd_rsp_valid),
    .cli_mif_wr_req_valid (cli_mif_wr_req_valid),
    .mif_cli_wr_req_ready (mif_cli_wr_req_ready),
    .cli_mif_wr_req       (cli_mif_wr_req),
    .cli_mif_wr_data_valid(cli_mif_wr_data_valid),
    .mif_cli_wr_data_ready(mif_cli_wr_data_ready),
    .cli_mif_wr_data      (cli_mif_wr_data),
    .mif_cli_wr_rsp_valid (mif_cli_wr_rsp_valid),
    .rd_count             (rd_count),
    .wr_count             (wr_count),
    .arvalid              (arvalid),
    .awvalid              (awvalid),
    .wvalid               (wvalid)
);
/* verilator lint_on SYNCASYNCNET */
