module hv_cmd_ctx
  import hv_pkg::*;
  import hv_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input stream_sw_t [NUM_STREAMS-1:0] regs_stream_sw,

    // software requests
    input  logic                    regs_ctx_open_valid,
    input  logic                    regs_ctx_close_valid,
    input  logic                    regs_ctx_pop_valid,
    input  logic                    regs_ctx_cpl_rd_en,
    input  logic     [STREAM_W-1:0] regs_ctx_stream,
    output cpl_rec_t                ctx_regs_cpl_rd_data,

    // completions, the picture path has priority over aborts
    input  logic                        pic_ctx_cpl_valid,
    input  logic      [   STREAM_W-1:0] pic_ctx_cpl_stream,
    input  cpl_info_t                   pic_ctx_cpl_info,
    input  logic                        sched_ctx_abort_valid,
    output logic                        ctx_sched_abort_ready,
    input  logic      [   STREAM_W-1:0] sched_ctx_abort_stream,
    input  logic      [NUM_STREAMS-1:0] sched_ctx_busy,

    // stream state
    output logic [NUM_STREAMS-1:0]                  ctx_open,
    output logic [NUM_STREAMS-1:0]                  ctx_closing,
    output logic [NUM_STREAMS-1:0][ RING_IDX_W-1:0] ctx_head,
    output logic [NUM_STREAMS-1:0][      SEQ_W-1:0] ctx_seq,
    output logic [NUM_STREAMS-1:0][CPL_COUNT_W-1:0] ctx_cpl_count,

    // completion event for the interrupt
    output logic                ctx_regs_cpl_valid,
    output logic [STREAM_W-1:0] ctx_regs_cpl_stream,
    output logic                ctx_regs_cpl_error
);

  localparam int unsigned CPL_RAM_DEPTH = NUM_STREAMS * CPL_DEPTH;

  logic push_valid;
  logic [STREAM_W-1:0] push_stream;
  cpl_info_t push_info;
  cpl_rec_t push_rec;

  logic [NUM_STREAMS-1:0][CPL_PTR_W-1:0] wr_ptr_q;
  logic [NUM_STREAMS-1:0][CPL_PTR_W-1:0] rd_ptr_q;
  logic [NUM_STREAMS-1:0] close_done;
  logic [NUM_STREAMS-1:0][RING_IDX_W-1:0] head_next;

  // completion source
  always_comb begin
    push_valid  = pic_ctx_cpl_valid || sched_ctx_abort_valid;
    push_stream = pic_ctx_cpl_valid ? pic_ctx_cpl_stream : sched_ctx_abort_stream;
    push_info   = pic_ctx_cpl_info;
    if (!pic_ctx_cpl_valid) begin
      push_info = '{mbs: '0, concealed: '0, code: STATUS_ABORTED};
    end
    push_rec = '{seq: ctx_seq[push_stream], info: push_info};
  end

  assign ctx_sched_abort_ready = !pic_ctx_cpl_valid;

  // per-stream next head and close completion
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      head_next[s] = ctx_head[s] + 1'b1;
      if (RING_SIZE_W'(head_next[s]) == regs_stream_sw[s].ring_size) begin
        head_next[s] = '0;
      end
      close_done[s] = ctx_closing[s] && !sched_ctx_busy[s] &&
          (ctx_head[s] == regs_stream_sw[s].tail);
    end
  end

  // flags, heads, sequence numbers and fifo pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_open <= '0;
      ctx_closing <= '0;
      ctx_head <= '0;
      ctx_seq <= '0;
      ctx_cpl_count <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (regs_ctx_open_valid && regs_ctx_stream == STREAM_W'(s)) begin
          ctx_open[s] <= 1'b1;
          ctx_closing[s] <= 1'b0;
          ctx_head[s] <= '0;
          ctx_seq[s] <= '0;
          ctx_cpl_count[s] <= '0;
          wr_ptr_q[s] <= '0;
          rd_ptr_q[s] <= '0;
        end else begin
          if (close_done[s]) begin
            ctx_open[s] <= 1'b0;
            ctx_closing[s] <= 1'b0;
          end else if (regs_ctx_close_valid && regs_ctx_stream == STREAM_W'(s) && ctx_open[s]) begin
            ctx_closing[s] <= 1'b1;
          end

          if (push_valid && push_stream == STREAM_W'(s)) begin
            ctx_head[s] <= head_next[s];
            ctx_seq[s]  <= ctx_seq[s] + 1'b1;
            wr_ptr_q[s] <= wr_ptr_q[s] + 1'b1;
          end

          if (regs_ctx_pop_valid && regs_ctx_stream == STREAM_W'(s) && ctx_cpl_count[s] != '0) begin
            rd_ptr_q[s] <= rd_ptr_q[s] + 1'b1;
            if (!(push_valid && push_stream == STREAM_W'(s))) begin
              ctx_cpl_count[s] <= ctx_cpl_count[s] - 1'b1;
            end
          end else if (push_valid && push_stream == STREAM_W'(s)) begin
            ctx_cpl_count[s] <= ctx_cpl_count[s] + 1'b1;
          end
        end
      end
    end
  end

  // completion records
  hv_ram_1r1w #(
      .WIDTH($bits(cpl_rec_t)),
      .DEPTH(CPL_RAM_DEPTH)
  ) u_cpl_ram (
      .clk(clk),
      .wr_en(push_valid),
      .wr_addr({push_stream, wr_ptr_q[push_stream]}),
      .wr_data(push_rec),
      .rd_en(regs_ctx_cpl_rd_en),
      .rd_addr({regs_ctx_stream, rd_ptr_q[regs_ctx_stream]}),
      .rd_data(ctx_regs_cpl_rd_data)
  );

  // interrupt event, in the cycle of the push
  assign ctx_regs_cpl_valid  = push_valid;
  assign ctx_regs_cpl_stream = push_stream;
  assign ctx_regs_cpl_error  = push_valid && push_info.code == STATUS_FENCE_ERROR;

endmodule
