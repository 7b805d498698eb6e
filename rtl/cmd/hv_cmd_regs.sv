module hv_cmd_regs
  import hv_pkg::*;
  import hv_cmd_pkg::*;
#(
    parameter bit AVC_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // apb4 slave
    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    // software fields of every stream
    output stream_sw_t [NUM_STREAMS-1:0] regs_stream_sw,

    // stream state
    input logic [NUM_STREAMS-1:0]                  ctx_regs_open,
    input logic [NUM_STREAMS-1:0]                  ctx_regs_closing,
    input logic [NUM_STREAMS-1:0][ RING_IDX_W-1:0] ctx_regs_head,
    input logic [NUM_STREAMS-1:0][CPL_COUNT_W-1:0] ctx_regs_cpl_count,

    // stream requests
    output logic                    regs_ctx_open_valid,
    output logic                    regs_ctx_close_valid,
    output logic                    regs_ctx_pop_valid,
    output logic                    regs_ctx_cpl_rd_en,
    output logic     [STREAM_W-1:0] regs_ctx_stream,
    input  cpl_rec_t                ctx_regs_cpl_rd_data,

    // completion events
    input logic                ctx_regs_cpl_valid,
    input logic [STREAM_W-1:0] ctx_regs_cpl_stream,
    input logic                ctx_regs_cpl_error,

    // picture control
    output logic                regs_pic_eng_reset_valid,
    input  logic                pic_regs_eng_busy,
    input  logic                pic_regs_busy,
    input  logic [STREAM_W-1:0] pic_regs_stream,

    // dpb table read at picture start, data one cycle after the grant
    input  logic                   pic_regs_dpb_rd_valid,
    output logic                   regs_pic_dpb_rd_ready,
    input  logic [   STREAM_W-1:0] pic_regs_dpb_rd_stream,
    input  logic [  DPB_IDX_W-1:0] pic_regs_dpb_rd_index,
    output logic [RING_BASE_W-1:0] regs_pic_dpb_rd_data
);

  localparam logic [31:0] ID_VALUE = 32'h4856_4443;
  localparam int unsigned IRQ_W = NUM_STREAMS + 1;
  localparam int unsigned DPB_RAM_DEPTH = NUM_STREAMS * NUM_DPB;
  localparam int unsigned DPB_RAM_ADDR_W = $clog2(DPB_RAM_DEPTH);
  localparam int unsigned DPB_LO_W = 24;
  localparam int unsigned DPB_HI_W = 8;

  // global offsets
  localparam logic [7:0] OFS_ID = 8'h00;
  localparam logic [7:0] OFS_BUILD = 8'h04;
  localparam logic [7:0] OFS_CTRL = 8'h08;
  localparam logic [7:0] OFS_STATUS = 8'h0C;
  localparam logic [7:0] OFS_IRQ_STATUS = 8'h10;
  localparam logic [7:0] OFS_IRQ_ENABLE = 8'h14;

  // stream offsets
  localparam logic [5:0] OFS_S_CFG = 6'h00;
  localparam logic [5:0] OFS_S_SIZE = 6'h04;
  localparam logic [5:0] OFS_S_RING_LO = 6'h08;
  localparam logic [5:0] OFS_S_RING_HI = 6'h0C;
  localparam logic [5:0] OFS_S_RING_SIZE = 6'h10;
  localparam logic [5:0] OFS_S_TAIL = 6'h14;
  localparam logic [5:0] OFS_S_HEAD = 6'h18;
  localparam logic [5:0] OFS_S_CTRL = 6'h1C;
  localparam logic [5:0] OFS_S_STATUS = 6'h20;
  localparam logic [5:0] OFS_S_CPL_SEQ = 6'h24;
  localparam logic [5:0] OFS_S_CPL_MBS = 6'h28;
  localparam logic [5:0] OFS_S_CPL_STATUS = 6'h2C;
  localparam logic [5:0] OFS_S_CPL_POP = 6'h30;
  localparam logic [5:0] OFS_S_DPB_BYTES = 6'h34;

  localparam logic [MB_DIM_W-1:0] MIN_DIM_MBS = MB_DIM_W'(3);
  localparam logic [MB_DIM_W-1:0] MAX_DIM_MBS = MB_DIM_W'(256);
  localparam logic [RING_SIZE_W-1:0] MAX_RING_SIZE = RING_SIZE_W'(4096);

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_DECODE,
    APB_READ,
    APB_RESP
  } apb_state_e;

  typedef enum logic [1:0] {
    REGION_NONE,
    REGION_GLOBAL,
    REGION_STREAM,
    REGION_DPB
  } region_e;

  // stream state seen by a read
  typedef struct packed {
    logic                   open;
    logic                   closing;
    logic                   active;
    logic [RING_IDX_W-1:0]  head;
    logic [CPL_COUNT_W-1:0] cpl_count;
  } stream_view_t;

  apb_state_e apb_state;
  logic [15:0] addr_q;
  logic [31:0] wdata_q;
  logic write_q;
  logic strb_ok_q;

  region_e region;
  logic [STREAM_W-1:0] stream_idx;
  logic [5:0] stream_ofs;
  logic stream_mapped;
  logic [DPB_IDX_W-1:0] dpb_idx;
  logic dpb_hi;
  logic global_mapped;
  logic mapped;

  region_e region_q;
  logic [5:0] stream_ofs_q;
  logic dpb_hi_q;
  logic err_q;
  logic [31:0] global_rd_q;
  // the macroblock count of a stream is not shown in a register
  /* verilator lint_off UNUSEDSIGNAL */
  stream_sw_t sel_sw_q;
  /* verilator lint_on UNUSEDSIGNAL */
  stream_view_t sel_view_q;
  logic [31:0] prdata_q;

  logic [NUM_STREAMS-1:0] stream_idle;
  logic [NUM_STREAMS-1:0] stream_active;
  stream_sw_t [NUM_STREAMS-1:0] sw_q;
  stream_sw_t cur_sw;
  logic open_ok;
  logic write_err;
  logic write_en;

  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  logic size_wr_s1;
  logic size_wr_s2;
  logic [MB_ADDR_W:0] size_prod_s2;
  logic [MB_DIM_W-1:0] size_width_s2;

  logic dpb_wr_lo;
  logic dpb_wr_hi;
  logic apb_dpb_rd;
  logic [DPB_RAM_ADDR_W-1:0] apb_dpb_addr;
  logic [DPB_RAM_ADDR_W-1:0] hw_dpb_addr;
  logic [DPB_RAM_ADDR_W-1:0] dpb_rd_addr;
  logic [DPB_LO_W-1:0] dpb_lo_rd_data;
  logic [DPB_HI_W-1:0] dpb_hi_rd_data;

  // address decode of the captured access
  always_comb begin
    stream_idx = addr_q[9:6] - 4'd4;
    stream_ofs = addr_q[5:0];
    dpb_idx = addr_q[7:3];
    dpb_hi = addr_q[2];
    global_mapped = (addr_q[15:8] == '0) && (addr_q[7:0] <= OFS_IRQ_ENABLE);
    stream_mapped = (stream_ofs <= OFS_S_DPB_BYTES);
    region = REGION_NONE;
    if (addr_q[1:0] == 2'b00) begin
      if (addr_q[15:8] == '0) begin
        region = global_mapped ? REGION_GLOBAL : REGION_NONE;
      end else if (addr_q[15:11] == '0 && addr_q[10:8] <= 3'd4) begin
        region = stream_mapped ? REGION_STREAM : REGION_NONE;
      end else if (addr_q[15:12] == 4'h1 && dpb_idx < DPB_IDX_W'(NUM_DPB)) begin
        region = REGION_DPB;
      end
    end
    mapped = (region != REGION_NONE);
  end

  // stream state per stream
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      stream_idle[s]   = !ctx_regs_open[s] && !ctx_regs_closing[s];
      stream_active[s] = pic_regs_busy && (pic_regs_stream == STREAM_W'(s));
    end
  end

  assign cur_sw = sw_q[stream_idx];

  always_comb begin
    open_ok = stream_idle[stream_idx] &&
        cur_sw.width_mbs >= MIN_DIM_MBS && cur_sw.width_mbs <= MAX_DIM_MBS &&
        cur_sw.height_mbs >= MIN_DIM_MBS && cur_sw.height_mbs <= MAX_DIM_MBS &&
        cur_sw.ring_size != '0 && cur_sw.ring_size <= MAX_RING_SIZE &&
        cur_sw.n_dpb <= N_DPB_W'(NUM_DPB) &&
        (cur_sw.n_dpb != '0 || cur_sw.standard == STD_JPEG);
  end

  // write checks
  always_comb begin
    write_err = !strb_ok_q || !mapped;
    if (region == REGION_STREAM) begin
      unique case (stream_ofs)
        OFS_S_CFG, OFS_S_SIZE, OFS_S_RING_LO, OFS_S_RING_HI, OFS_S_RING_SIZE: begin
          if (!stream_idle[stream_idx]) write_err = 1'b1;
        end
        OFS_S_TAIL: begin
          if (RING_SIZE_W'(wdata_q[RING_IDX_W-1:0]) >= cur_sw.ring_size) write_err = 1'b1;
        end
        OFS_S_CTRL: begin
          if (wdata_q[0] && !open_ok) write_err = 1'b1;
        end
        default: ;
      endcase
    end
    if (region == REGION_DPB && !stream_idle[addr_q[11:8]]) begin
      write_err = 1'b1;
    end
  end

  assign write_en = (apb_state == APB_DECODE) && write_q && !write_err;

  // apb sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state <= APB_IDLE;
      addr_q <= '0;
      wdata_q <= '0;
      write_q <= 1'b0;
      strb_ok_q <= 1'b0;
    end else begin
      unique case (apb_state)
        APB_IDLE: begin
          if (psel && penable) begin
            addr_q <= paddr;
            wdata_q <= pwdata;
            write_q <= pwrite;
            strb_ok_q <= !pwrite || (pstrb == 4'hF);
            apb_state <= APB_DECODE;
          end
        end
        APB_DECODE: apb_state <= APB_READ;
        APB_READ: apb_state <= APB_RESP;
        APB_RESP: apb_state <= APB_IDLE;
        default: apb_state <= APB_IDLE;
      endcase
    end
  end

  // decode stage of the read path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_q <= REGION_NONE;
      stream_ofs_q <= '0;
      dpb_hi_q <= 1'b0;
      err_q <= 1'b0;
      global_rd_q <= '0;
      sel_sw_q <= '0;
      sel_view_q <= '0;
    end else if (apb_state == APB_DECODE) begin
      region_q <= region;
      stream_ofs_q <= stream_ofs;
      dpb_hi_q <= dpb_hi;
      err_q <= write_q ? write_err : !mapped;
      sel_sw_q <= cur_sw;
      sel_view_q <= '{
          open: ctx_regs_open[stream_idx],
          closing: ctx_regs_closing[stream_idx],
          active: stream_active[stream_idx],
          head: ctx_regs_head[stream_idx],
          cpl_count: ctx_regs_cpl_count[stream_idx]
      };
      unique case (addr_q[7:0])
        OFS_ID: global_rd_q <= ID_VALUE;
        OFS_BUILD:
        global_rd_q <= {
          8'h0, 8'(AVC_BUILD ? 8 : 16), 8'(NUM_STREAMS), 3'b000, 2'b10, !AVC_BUILD, 1'b1, AVC_BUILD
        };
        OFS_CTRL: global_rd_q <= {31'h0, pic_regs_eng_busy};
        OFS_STATUS: begin
          global_rd_q <= {
            24'h0, pic_regs_busy ? pic_regs_stream : 4'h0, 2'b00, pic_regs_busy, pic_regs_eng_busy
          };
        end
        OFS_IRQ_STATUS: global_rd_q <= 32'(irq_status_q);
        OFS_IRQ_ENABLE: global_rd_q <= 32'(irq_enable_q);
        default: global_rd_q <= '0;
      endcase
    end
  end

  // final read mux
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q <= '0;
    end else if (apb_state == APB_READ) begin
      prdata_q <= '0;
      unique case (region_q)
        REGION_GLOBAL: prdata_q <= global_rd_q;
        REGION_DPB: begin
          prdata_q <= dpb_hi_q ? {24'h0, dpb_hi_rd_data} : {dpb_lo_rd_data, 8'h0};
        end
        REGION_STREAM: begin
          unique case (stream_ofs_q)
            OFS_S_CFG: begin
              prdata_q <= {
                23'h0,
                sel_sw_q.n_dpb,
                sel_sw_q.interlaced,
                sel_sw_q.out_fmt == OUT_NV12,
                sel_sw_q.standard
              };
            end
            OFS_S_SIZE: begin
              prdata_q <= {7'h0, sel_sw_q.height_mbs[8:0], 7'h0, sel_sw_q.width_mbs[8:0]};
            end
            OFS_S_RING_LO: prdata_q <= {sel_sw_q.ring_base[23:0], 8'h0};
            OFS_S_RING_HI: prdata_q <= {24'h0, sel_sw_q.ring_base[31:24]};
            OFS_S_RING_SIZE: prdata_q <= 32'(sel_sw_q.ring_size);
            OFS_S_TAIL: prdata_q <= 32'(sel_sw_q.tail);
            OFS_S_HEAD: prdata_q <= 32'(sel_view_q.head);
            OFS_S_STATUS: begin
              prdata_q <= {
                20'h0,
                sel_view_q.cpl_count,
                4'h0,
                sel_view_q.active,
                !sel_view_q.open && !sel_view_q.closing,
                sel_view_q.closing,
                sel_view_q.open
              };
            end
            OFS_S_CPL_SEQ: begin
              if (sel_view_q.cpl_count != '0) prdata_q <= ctx_regs_cpl_rd_data.seq;
            end
            OFS_S_CPL_MBS: begin
              if (sel_view_q.cpl_count != '0) prdata_q <= 32'(ctx_regs_cpl_rd_data.info.mbs);
            end
            OFS_S_CPL_STATUS: begin
              if (sel_view_q.cpl_count != '0) begin
                prdata_q <= {
                  1'b1,
                  3'h0,
                  ctx_regs_cpl_rd_data.info.code,
                  6'h0,
                  ctx_regs_cpl_rd_data.info.concealed
                };
              end
            end
            OFS_S_DPB_BYTES: prdata_q <= 32'(sel_sw_q.dpb_bytes);
            default: ;
          endcase
        end
        default: ;
      endcase
    end
  end

  assign pready  = (apb_state == APB_RESP);
  assign prdata  = (apb_state == APB_RESP && !write_q) ? prdata_q : '0;
  assign pslverr = (apb_state == APB_RESP) && err_q;

  // stream software fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_q <= '0;
    end else begin
      if (write_en && region == REGION_STREAM) begin
        unique case (stream_ofs)
          OFS_S_CFG: begin
            sw_q[stream_idx].standard <= std_e'(wdata_q[1:0]);
            sw_q[stream_idx].out_fmt <= out_fmt_e'(wdata_q[2]);
            sw_q[stream_idx].interlaced <= wdata_q[3];
            sw_q[stream_idx].n_dpb <= wdata_q[8:4];
          end
          OFS_S_SIZE: begin
            sw_q[stream_idx].width_mbs  <= MB_DIM_W'(wdata_q[8:0]);
            sw_q[stream_idx].height_mbs <= MB_DIM_W'(wdata_q[24:16]);
          end
          OFS_S_RING_LO: sw_q[stream_idx].ring_base[23:0] <= wdata_q[31:8];
          OFS_S_RING_HI: sw_q[stream_idx].ring_base[31:24] <= wdata_q[7:0];
          OFS_S_RING_SIZE: sw_q[stream_idx].ring_size <= wdata_q[RING_SIZE_W-1:0];
          OFS_S_TAIL: sw_q[stream_idx].tail <= wdata_q[RING_IDX_W-1:0];
          default: ;
        endcase
      end

      // macroblocks and buffer bytes follow an s_size write
      if (size_wr_s2) begin
        sw_q[stream_idx].size_mbs <= size_prod_s2[MB_ADDR_W-1:0];
        sw_q[stream_idx].dpb_bytes <= DPB_BYTES_W'(size_prod_s2) * DPB_BYTES_W'(DPB_MB_BYTES) +
            DPB_BYTES_W'(size_width_s2) * DPB_BYTES_W'(SCRATCH_COL_BYTES);
      end
    end
  end

  // one multiply stage after the size write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_wr_s1 <= 1'b0;
      size_wr_s2 <= 1'b0;
      size_prod_s2 <= '0;
      size_width_s2 <= '0;
    end else begin
      size_wr_s1 <= write_en && region == REGION_STREAM && stream_ofs == OFS_S_SIZE;
      size_wr_s2 <= size_wr_s1;
      if (size_wr_s1) begin
        size_prod_s2  <= (MB_ADDR_W + 1)'(wdata_q[8:0] * wdata_q[24:16]);
        size_width_s2 <= MB_DIM_W'(wdata_q[8:0]);
      end
    end
  end

  assign regs_stream_sw = sw_q;

  // stream requests
  assign regs_ctx_stream = stream_idx;
  assign regs_ctx_open_valid = write_en && region == REGION_STREAM && stream_ofs == OFS_S_CTRL &&
      wdata_q[0];
  assign regs_ctx_close_valid = write_en && region == REGION_STREAM && stream_ofs == OFS_S_CTRL &&
      wdata_q[1];
  assign regs_ctx_pop_valid = write_en && region == REGION_STREAM && stream_ofs == OFS_S_CPL_POP;
  assign regs_ctx_cpl_rd_en = (apb_state == APB_DECODE) && !write_q && region == REGION_STREAM;
  assign regs_pic_eng_reset_valid = write_en && region == REGION_GLOBAL &&
      addr_q[7:0] == OFS_CTRL && wdata_q[0];

  // interrupt, a set wins over a clear of the same bit
  always_comb begin
    irq_set = '0;
    if (ctx_regs_cpl_valid) begin
      irq_set[{1'b0, ctx_regs_cpl_stream}] = 1'b1;
      irq_set[NUM_STREAMS] = ctx_regs_cpl_error;
    end
    irq_clear = '0;
    if (write_en && region == REGION_GLOBAL && addr_q[7:0] == OFS_IRQ_STATUS) begin
      irq_clear = wdata_q[IRQ_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (write_en && region == REGION_GLOBAL && addr_q[7:0] == OFS_IRQ_ENABLE) begin
        irq_enable_q <= wdata_q[IRQ_W-1:0];
      end
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // dpb address table, low and high parts written separately
  function automatic logic [DPB_RAM_ADDR_W-1:0] dpb_ram_addr(input logic [STREAM_W-1:0] stream,
                                                             input logic [DPB_IDX_W-1:0] index);
    return {stream, 4'h0} + DPB_RAM_ADDR_W'(stream) + DPB_RAM_ADDR_W'(index);
  endfunction

  assign apb_dpb_addr = dpb_ram_addr(addr_q[11:8], dpb_idx);
  assign hw_dpb_addr = dpb_ram_addr(pic_regs_dpb_rd_stream, pic_regs_dpb_rd_index);
  assign dpb_wr_lo = write_en && region == REGION_DPB && !dpb_hi;
  assign dpb_wr_hi = write_en && region == REGION_DPB && dpb_hi;
  assign apb_dpb_rd = (apb_state == APB_DECODE) && !write_q && region == REGION_DPB;
  assign regs_pic_dpb_rd_ready = !apb_dpb_rd;
  assign dpb_rd_addr = apb_dpb_rd ? apb_dpb_addr : hw_dpb_addr;
  assign regs_pic_dpb_rd_data = {dpb_hi_rd_data, dpb_lo_rd_data};

  hv_ram_1r1w #(
      .WIDTH(DPB_LO_W),
      .DEPTH(DPB_RAM_DEPTH)
  ) u_dpb_lo (
      .clk(clk),
      .wr_en(dpb_wr_lo),
      .wr_addr(apb_dpb_addr),
      .wr_data(wdata_q[31:8]),
      .rd_en(apb_dpb_rd || pic_regs_dpb_rd_valid),
      .rd_addr(dpb_rd_addr),
      .rd_data(dpb_lo_rd_data)
  );

  hv_ram_1r1w #(
      .WIDTH(DPB_HI_W),
      .DEPTH(DPB_RAM_DEPTH)
  ) u_dpb_hi (
      .clk(clk),
      .wr_en(dpb_wr_hi),
      .wr_addr(apb_dpb_addr),
      .wr_data(wdata_q[7:0]),
      .rd_en(apb_dpb_rd || pic_regs_dpb_rd_valid),
      .rd_addr(dpb_rd_addr),
      .rd_data(dpb_hi_rd_data)
  );

endmodule
