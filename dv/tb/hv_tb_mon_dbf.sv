module hv_tb_mon_dbf
  import hv_pkg::*;
  import hv_tb_mon_pkg::*;
(
    // records carry more than the reference model compares
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       clk,
    input pic_cfg_t   cmd_pic_cfg,
    input logic       ipred_dbf_pix_valid,
    input logic       dbf_ipred_pix_ready,
    input pix_blk_t   ipred_dbf_pix,
    input logic       ipred_dbf_mb_valid,
    input logic       dbf_ipred_mb_ready,
    input mb_rec_t    ipred_dbf_mb,
    input logic       dbf_mif_wr_req_valid,
    input logic       mif_dbf_wr_req_ready,
    input mem_req_t   dbf_mif_wr_req,
    input logic       dbf_mif_wr_data_valid,
    input logic       mif_dbf_wr_data_ready,
    input mem_wdata_t dbf_mif_wr_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  always_ff @(posedge clk) begin
    if (ipred_dbf_pix_valid && dbf_ipred_pix_ready)
      hv_mon_blk(LINK_IPRED_DBF, 32'(ipred_dbf_pix.blk), 64'(ipred_dbf_pix.pix[7:0]),
                 64'(ipred_dbf_pix.pix[15:8]), 64'd0, 64'd0);
    if (ipred_dbf_mb_valid && dbf_ipred_mb_ready)
      send_mb(LINK_IPRED_DBF, cmd_pic_cfg, ipred_dbf_mb.info, 32'hFFFFFF);
    if (dbf_mif_wr_req_valid && mif_dbf_wr_req_ready)
      hv_mon_wr_req(32'(cmd_pic_cfg.stream), cmd_pic_cfg.seq, 64'(dbf_mif_wr_req.addr),
                    32'(dbf_mif_wr_req.len));
    if (dbf_mif_wr_data_valid && mif_dbf_wr_data_ready)
      hv_mon_wr_beat(dbf_mif_wr_data.data[63:0], dbf_mif_wr_data.data[127:64],
                     32'(dbf_mif_wr_data.strb), 32'(dbf_mif_wr_data.last));
  end

endmodule
