`timescale 1ns / 1ps

module hv_gl_reset_tb #(
    parameter bit AVC_BUILD    = 1'b0,
    parameter int RESET_CYCLES = 8,
    parameter int IDLE_CYCLES  = 32
);

  localparam int AXI_DW = AVC_BUILD ? 64 : 128;
  localparam int AXI_SW = AXI_DW / 8;
  localparam int ADDR_W = 40;
  localparam int AXI_ID_W = 4;
  localparam int MAX_WAITS = 16;
  localparam int MAX_REPORTS = 200;

  // inputs at their idle values, every AXI ready high
  logic                clk = 1'b0;
  logic                rst_n = 1'b1;
  logic [        15:0] paddr = '0;
  logic                psel = 1'b0;
  logic                penable = 1'b0;
  logic                pwrite = 1'b0;
  logic [        31:0] pwdata = '0;
  logic [         3:0] pstrb = '0;
  logic [         2:0] pprot = '0;
  logic                awready = 1'b1;
  logic                wready = 1'b1;
  logic [AXI_ID_W-1:0] bid = '0;
  logic [         1:0] bresp = '0;
  logic                bvalid = 1'b0;
  logic                arready = 1'b1;
  logic [AXI_ID_W-1:0] rid = '0;
  logic [  AXI_DW-1:0] rdata = '0;
  logic [         1:0] rresp = '0;
  logic                rlast = 1'b0;
  logic                rvalid = 1'b0;

  wire  [        31:0] prdata;
  wire                 pready;
  wire                 pslverr;
  wire  [AXI_ID_W-1:0] awid;
  wire  [  ADDR_W-1:0] awaddr;
  wire  [         7:0] awlen;
  wire  [         2:0] awsize;
  wire  [         1:0] awburst;
  wire                 awlock;
  wire  [         3:0] awcache;
  wire  [         2:0] awprot;
  wire  [         3:0] awqos;
  wire                 awvalid;
  wire  [  AXI_DW-1:0] wdata;
  wire  [  AXI_SW-1:0] wstrb;
  wire                 wlast;
  wire                 wvalid;
  wire                 bready;
  wire  [AXI_ID_W-1:0] arid;
  wire  [  ADDR_W-1:0] araddr;
  wire  [         7:0] arlen;
  wire  [         2:0] arsize;
  wire  [         1:0] arburst;
  wire                 arlock;
  wire  [         3:0] arcache;
  wire  [         2:0] arprot;
  wire  [         3:0] arqos;
  wire                 arvalid;
  wire                 rready;
  wire                 irq;

  hv_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awlock(awlock),
      .awcache(awcache),
      .awprot(awprot),
      .awqos(awqos),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arlock(arlock),
      .arcache(arcache),
      .arprot(arprot),
      .arqos(arqos),
      .arvalid(arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(rready),
      .irq(irq)
  );

  always #5 clk = ~clk;

  int edges = 0;
  int live_from = 1 << 30;
  int samples = 0;
  int reads = 0;
  int errors = 0;

  always @(posedge clk) edges = edges + 1;

  function automatic bit unknown(input logic [255:0] value);
    return ^value === 1'bx;
  endfunction

  task automatic fail(input string what);
    errors = errors + 1;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d at %0t ps: %s", edges, $time, what);
  endtask

  task automatic check_bit(input string name, input logic value, input bit compare, input logic expected);
    if (value !== 1'b0 && value !== 1'b1) fail($sformatf("%s is %b", name, value));
    else if (compare && value !== expected) fail($sformatf("%s is %b, expected %b", name, value, expected));
  endtask

  // the logic leaves reset on the second rising edge after rst_n rises
  task automatic check_outputs();
    bit live;
    live = edges >= live_from;
    samples = samples + 1;
    check_bit("pready", pready, !live, 1'b0);
    check_bit("pslverr", pslverr, 1'b0, 1'b0);
    check_bit("awvalid", awvalid, 1'b1, 1'b0);
    check_bit("wvalid", wvalid, 1'b1, 1'b0);
    check_bit("wlast", wlast, 1'b0, 1'b0);
    check_bit("bready", bready, live, 1'b1);
    check_bit("arvalid", arvalid, 1'b1, 1'b0);
    check_bit("rready", rready, live, 1'b1);
    check_bit("irq", irq, 1'b1, 1'b0);
  endtask

  // inputs change on the falling edge, and the outputs are checked there and
  // just before the next rising edge
  task automatic next_cycle();
    #4 check_outputs();
    @(negedge clk) check_outputs();
  endtask

  task automatic apb_read(input logic [15:0] address, input logic [31:0] expected, input logic error_expected);
    int waits;
    paddr = address;
    pwrite = 1'b0;
    pstrb = 4'h0;
    psel = 1'b1;
    penable = 1'b0;
    next_cycle();
    penable = 1'b1;
    waits = 0;
    forever begin
      #4 check_outputs();
      if (pready === 1'b1) begin
        reads = reads + 1;
        if (unknown(prdata)) fail($sformatf("read of 0x%04h: prdata is %h", address, prdata));
        else if (prdata !== expected)
          fail($sformatf("read of 0x%04h: prdata is %h, expected %h", address, prdata, expected));
        if (pslverr !== error_expected)
          fail($sformatf("read of 0x%04h: pslverr is %b, expected %b", address, pslverr, error_expected));
        @(negedge clk) check_outputs();
        break;
      end
      @(negedge clk) check_outputs();
      waits = waits + 1;
      if (waits > MAX_WAITS) begin
        fail($sformatf("read of 0x%04h: no pready in %0d cycles", address, MAX_WAITS));
        break;
      end
    end
    psel = 1'b0;
    penable = 1'b0;
    paddr = '0;
    next_cycle();
  endtask

  // payload is only required to be known while its valid is high
  always @(negedge clk) begin
    if (awvalid === 1'b1 && unknown({awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}))
      fail("awvalid high with an unknown AW payload");
    if (wvalid === 1'b1 && unknown({wdata, wstrb})) fail("wvalid high with unknown write data or strobes");
    if (arvalid === 1'b1 && unknown({arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}))
      fail("arvalid high with an unknown AR payload");
  end

  initial begin
    #1 rst_n = 1'b0;
    #1 check_outputs();
    @(negedge clk) check_outputs();
    repeat (RESET_CYCLES - 1) next_cycle();

    rst_n = 1'b1;
    live_from = edges + 2;
    repeat (IDLE_CYCLES) next_cycle();

    // ID, STATUS, IRQ_STATUS, IRQ_ENABLE, S_HEAD of streams 0 and 15, and an unmapped address
    apb_read(16'h0000, 32'h4856_4443, 1'b0);
    apb_read(16'h000C, 32'h0000_0000, 1'b0);
    apb_read(16'h0010, 32'h0000_0000, 1'b0);
    apb_read(16'h0014, 32'h0000_0000, 1'b0);
    apb_read(16'h0118, 32'h0000_0000, 1'b0);
    apb_read(16'h04D8, 32'h0000_0000, 1'b0);
    apb_read(16'h0018, 32'h0000_0000, 1'b1);
    repeat (IDLE_CYCLES) next_cycle();

    if (errors > MAX_REPORTS) $display("ERROR %0d more errors not shown", errors - MAX_REPORTS);
    if (errors != 0 || reads != 7) $fatal(1, "FAIL gl_reset: %0d errors, %0d of 7 reads completed", errors, reads);
    $display("PASS gl_reset: %0d cycles, %0d samples, %0d reads, out of reset at cycle %0d", edges, samples, reads,
             live_from);
    $finish;
  end

endmodule
