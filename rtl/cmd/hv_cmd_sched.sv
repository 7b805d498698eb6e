module hv_cmd_sched
  import hv_pkg::*;
  import hv_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // stream state
    input stream_sw_t [NUM_STREAMS-1:0]                  regs_stream_sw,
    input logic       [NUM_STREAMS-1:0]                  ctx_open,
    input logic       [NUM_STREAMS-1:0]                  ctx_closing,
    input logic       [NUM_STREAMS-1:0][ RING_IDX_W-1:0] ctx_head,
    input logic       [NUM_STREAMS-1:0][CPL_COUNT_W-1:0] ctx_cpl_count,

    // pictures held by the engine
    input logic                pic_sched_active_valid,
    input logic [STREAM_W-1:0] pic_sched_active_stream,
    input logic                fetch_sched_pf_valid,
    input logic [STREAM_W-1:0] fetch_sched_pf_stream,

    // next picture to prefetch
    input  logic                  fetch_sched_pick_ready,
    output logic                  sched_fetch_pick_valid,
    output logic [  STREAM_W-1:0] sched_fetch_pick_stream,
    output logic [RING_IDX_W-1:0] sched_fetch_pick_entry,

    // entries of closing streams
    output logic                   sched_ctx_abort_valid,
    input  logic                   ctx_sched_abort_ready,
    output logic [   STREAM_W-1:0] sched_ctx_abort_stream,
    output logic [NUM_STREAMS-1:0] sched_ctx_busy
);

  logic arb_valid_q;
  logic [STREAM_W-1:0] arb_stream_q;
  logic [STREAM_W-1:0] arb_last_q;
  logic pick_valid_q;
  logic [STREAM_W-1:0] pick_stream_q;
  logic [RING_IDX_W-1:0] pick_entry_q;

  logic [NUM_STREAMS-1:0] active_hit;
  logic [NUM_STREAMS-1:0] pending_hit;
  logic [NUM_STREAMS-1:0][1:0] pend;
  logic [NUM_STREAMS-1:0][RING_IDX_W-1:0] head_next;
  logic [NUM_STREAMS-1:0] elig;
  logic [NUM_STREAMS-1:0] elig_q;
  logic [NUM_STREAMS-1:0] abort_elig;
  logic [NUM_STREAMS-1:0] abort_elig_q;

  logic abort_valid_q;
  logic abort_taken_q;
  logic [STREAM_W-1:0] abort_stream_q;
  logic [STREAM_W-1:0] abort_last_q;

  logic [RING_IDX_W-1:0] entry_next;

  function automatic logic [STREAM_W-1:0] rr_pick(input logic [NUM_STREAMS-1:0] req,
                                                  input logic [STREAM_W-1:0] last);
    logic [NUM_STREAMS-1:0] rotated;
    logic [STREAM_W-1:0] offset;
    logic [STREAM_W:0] shift;
    shift   = {1'b0, last + 1'b1};
    rotated = (req >> shift) | (req << ((STREAM_W + 1)'(NUM_STREAMS) - shift));
    offset  = '0;
    for (int i = NUM_STREAMS - 1; i >= 0; i--) begin
      if (rotated[i]) offset = STREAM_W'(i);
    end
    return last + 1'b1 + offset;
  endfunction

  // pictures counted against each stream
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      active_hit[s] = pic_sched_active_valid && pic_sched_active_stream == STREAM_W'(s);
      pending_hit[s] = (fetch_sched_pf_valid && fetch_sched_pf_stream == STREAM_W'(s)) ||
          (arb_valid_q && arb_stream_q == STREAM_W'(s)) ||
          (pick_valid_q && pick_stream_q == STREAM_W'(s));
      pend[s] = {1'b0, active_hit[s]} + {1'b0, pending_hit[s]};
      sched_ctx_busy[s] = active_hit[s] || pending_hit[s];
    end
  end

  // eligibility per stream
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      head_next[s] = ctx_head[s] + 1'b1;
      if (RING_SIZE_W'(head_next[s]) == regs_stream_sw[s].ring_size) begin
        head_next[s] = '0;
      end
      elig[s] = ctx_open[s] && !ctx_closing[s] &&
          (ctx_cpl_count[s] + CPL_COUNT_W'(pend[s]) < CPL_COUNT_W'(CPL_DEPTH));
      unique case (pend[s])
        2'd0: elig[s] = elig[s] && (ctx_head[s] != regs_stream_sw[s].tail);
        2'd1: begin
          elig[s] = elig[s] && (ctx_head[s] != regs_stream_sw[s].tail) &&
              (head_next[s] != regs_stream_sw[s].tail);
        end
        default: elig[s] = 1'b0;
      endcase
      abort_elig[s] = ctx_closing[s] && !sched_ctx_busy[s] &&
          (ctx_head[s] != regs_stream_sw[s].tail) &&
          (ctx_cpl_count[s] != CPL_COUNT_W'(CPL_DEPTH));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elig_q <= '0;
      abort_elig_q <= '0;
    end else begin
      elig_q <= elig;
      abort_elig_q <= abort_elig;
    end
  end

  // entry of the picked stream, one past the picture in flight
  always_comb begin
    entry_next = ctx_head[arb_valid_q?arb_stream_q : pick_stream_q];
    if (active_hit[arb_valid_q?arb_stream_q : pick_stream_q]) begin
      entry_next = head_next[arb_valid_q?arb_stream_q : pick_stream_q];
    end
  end

  // round robin pick, then the ring entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_valid_q <= 1'b0;
      arb_stream_q <= '0;
      arb_last_q <= STREAM_W'(NUM_STREAMS - 1);
      pick_valid_q <= 1'b0;
      pick_stream_q <= '0;
      pick_entry_q <= '0;
    end else begin
      if (!arb_valid_q && !pick_valid_q && fetch_sched_pick_ready && (elig_q != '0)) begin
        arb_valid_q  <= 1'b1;
        arb_stream_q <= rr_pick(elig_q, arb_last_q);
        arb_last_q   <= rr_pick(elig_q, arb_last_q);
      end else if (arb_valid_q) begin
        arb_valid_q   <= 1'b0;
        pick_valid_q  <= 1'b1;
        pick_stream_q <= arb_stream_q;
        pick_entry_q  <= entry_next;
      end else if (pick_valid_q) begin
        if (fetch_sched_pick_ready) begin
          pick_valid_q <= 1'b0;
        end else begin
          pick_entry_q <= entry_next;
        end
      end
    end
  end

  assign sched_fetch_pick_valid  = pick_valid_q;
  assign sched_fetch_pick_stream = pick_stream_q;
  assign sched_fetch_pick_entry  = pick_entry_q;

  // aborts, one cycle apart so that the registered eligibility has seen the last one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_valid_q  <= 1'b0;
      abort_taken_q  <= 1'b0;
      abort_stream_q <= '0;
      abort_last_q   <= STREAM_W'(NUM_STREAMS - 1);
    end else begin
      abort_taken_q <= abort_valid_q && ctx_sched_abort_ready;
      if (abort_valid_q) begin
        if (ctx_sched_abort_ready) abort_valid_q <= 1'b0;
      end else if (!abort_taken_q && (abort_elig_q != '0)) begin
        abort_valid_q  <= 1'b1;
        abort_stream_q <= rr_pick(abort_elig_q, abort_last_q);
        abort_last_q   <= rr_pick(abort_elig_q, abort_last_q);
      end
    end
  end

  assign sched_ctx_abort_valid  = abort_valid_q;
  assign sched_ctx_abort_stream = abort_stream_q;

endmodule
