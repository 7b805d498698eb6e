// assertions sample the reset synchronously through disable iff, which is harmless
/* verilator lint_off SYNCASYNCNET */
module hv_axi_chk
  import hv_pkg::*;
#(
    parameter  int unsigned AXI_DW = 128,
    localparam int unsigned AXI_SW = AXI_DW / 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic [AXI_ID_W-1:0] awid,
    input logic [  ADDR_W-1:0] awaddr,
    input logic [   LEN_W-1:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    input logic                awlock,
    input logic [         3:0] awcache,
    input logic [         2:0] awprot,
    input logic [         3:0] awqos,
    input logic                awvalid,
    input logic                awready,
    input logic [  AXI_DW-1:0] wdata,
    input logic [  AXI_SW-1:0] wstrb,
    input logic                wlast,
    input logic                wvalid,
    input logic                wready,
    input logic [AXI_ID_W-1:0] bid,
    input logic                bvalid,
    input logic                bready,
    input logic [AXI_ID_W-1:0] arid,
    input logic [  ADDR_W-1:0] araddr,
    input logic [   LEN_W-1:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    input logic                arlock,
    input logic [         3:0] arcache,
    input logic [         2:0] arprot,
    input logic [         3:0] arqos,
    input logic                arvalid,
    input logic                arready,
    input logic [AXI_ID_W-1:0] rid,
    input logic                rvalid,
    input logic                rready
);

  localparam logic [2:0] BEAT_SIZE = (AXI_DW == 128) ? 3'd4 : 3'd3;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned MAX_BURST_BYTES = 256;

  function automatic logic burst_ok(input logic [11:0] addr, input logic [LEN_W-1:0] len);
    logic [13:0] bytes;
    bytes = (14'(len) + 1'b1) * 14'(AXI_SW);
    return (addr[3:0] == '0) && (bytes <= 14'(MAX_BURST_BYTES))
        && ((14'(addr) + bytes) <= 14'(PAGE_BYTES));
  endfunction

  // quiet in reset, responses never held off
  // checked from the second cycle of reset, because a simulation that starts with rst_n low
  // sees no falling edge and the flops take their reset values at the first clock
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !awvalid && !wvalid && !arvalid);
  a_resp_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rready && bready);

  // valid held with a stable payload until ready
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}
  ));

  // burst form, no 4 KB crossing
  a_aw_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> (awsize == BEAT_SIZE) && (awburst == 2'b01) && !awlock && (awcache == 4'b0011)
      && (awprot == '0) && (awqos == '0) && (awid < AXI_ID_W'(NUM_WR_CLIENTS)) && burst_ok(
      awaddr[11:0], awlen
  ));
  a_ar_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> (arsize == BEAT_SIZE) && (arburst == 2'b01) && !arlock && (arcache == 4'b0011)
      && (arprot == '0) && (arqos == '0) && (arid < AXI_ID_W'(NUM_RD_CLIENTS)) && burst_ok(
      araddr[11:0], arlen
  ));

  // the slave answers only ids in use
  a_rid :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rid < AXI_ID_W'(NUM_RD_CLIENTS));
  a_bid :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bid < AXI_ID_W'(NUM_WR_CLIENTS));

  // wlast on beat len+1 of the matching aw, which may come before or after its data
  int unsigned aw_lens [$];
  int unsigned w_lens  [$];
  int unsigned w_beats;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_lens.delete();
      w_beats <= 0;
    end else begin
      if (awvalid && awready) begin
        aw_lens.push_back(int'(awlen));
      end
      if (wvalid && wready) begin
        if (aw_lens.size() > w_lens.size()) begin
          a_wlast_place :
          assert (wlast == (w_beats == aw_lens[w_lens.size()]))
          else
            $error(
                "wlast %0d on beat %0d of a burst of len %0d",
                wlast,
                w_beats,
                aw_lens[w_lens.size()]
            );
        end
        a_w_length :
        assert (w_beats < 256)
        else $error("w burst without wlast");
        if (wlast) begin
          w_lens.push_back(w_beats);
          w_beats <= 0;
        end else begin
          w_beats <= w_beats + 1;
        end
      end
      while ((aw_lens.size() != 0) && (w_lens.size() != 0)) begin
        a_w_len_match :
        assert (aw_lens[0] == w_lens[0])
        else $error("w burst of len %0d for awlen %0d", w_lens[0], aw_lens[0]);
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
    end
  end

endmodule

bind hv_mif hv_axi_chk #(
    .AXI_DW(AXI_DW)
) u_hv_axi_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awid   (awid),
    .awaddr (awaddr),
    .awlen  (awlen),
    .awsize (awsize),
    .awburst(awburst),
    .awlock (awlock),
    .awcache(awcache),
    .awprot (awprot),
    .awqos  (awqos),
    .awvalid(awvalid),
    .awready(awready),
    .wdata  (wdata),
    .wstrb  (wstrb),
    .wlast  (wlast),
    .wvalid (wvalid),
    .wready (wready),
    .bid    (bid),
    .bvalid (bvalid),
    .bready (bready),
    .arid   (arid),
    .araddr (araddr),
    .arlen  (arlen),
    .arsize (arsize),
    .arburst(arburst),
    .arlock (arlock),
    .arcache(arcache),
    .arprot (arprot),
    .arqos  (arqos),
    .arvalid(arvalid),
    .arready(arready),
    .rid    (rid),
    .rvalid (rvalid),
    .rready (rready)
);
/* verilator lint_on SYNCASYNCNET */
