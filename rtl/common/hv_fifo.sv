module hv_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count
);

  // storage above the flop limit of the memory wrappers goes to hv_ram_1r1w in every build,
  // so simulation sees the same latency as the macros
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_RAM = (WIDTH * DEPTH > FLOP_MAX_BITS);

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic push;
  logic pop;
  logic write;
  logic read;

  assign in_ready = (count != COUNT_W'(DEPTH));
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(DEPTH - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  // pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
    end else if (clear) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
    end else begin
      if (write) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (read) begin
        read_ptr <= next_ptr(read_ptr);
      end
      if (push != pop) begin
        count <= push ? count + 1'b1 : count - 1'b1;
      end
    end
  end

  if (!USE_RAM) begin : g_flops
    logic [DEPTH-1:0][WIDTH-1:0] storage;

    assign write = push;
    assign read = pop;
    assign out_valid = (count != '0);
    assign out_data = storage[read_ptr];

    // storage, no reset
    always_ff @(posedge clk) begin
      if (push) begin
        storage[write_ptr] <= in_data;
      end
    end
  end else begin : g_ram
    // three output slots cover the two-cycle fetch, so a word can be fetched every cycle
    // without a path from out_ready to the ram. a push goes straight to the slots whenever the
    // ram holds nothing older and the slots have room beside a fetch on its way, which keeps
    // out_valid equal to count != 0 as in the flop form.
    localparam int unsigned SLOTS = 3;

    logic [COUNT_W-1:0] stored;
    logic arriving;
    logic room;
    logic bypass;
    logic [1:0] held;
    logic [1:0] fill;
    logic [1:0] behind;
    logic [SLOTS-1:0][WIDTH-1:0] slot;
    logic [WIDTH-1:0] ram_data;

    assign room = ({1'b0, held} + 3'(arriving) < 3'(SLOTS));
    assign bypass = push && (stored == '0) && room;
    assign write = push && !bypass;
    assign read = (stored != '0) && room;
    assign out_valid = (held != '0);
    assign out_data = slot[0];

    hv_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (write),
        .wr_addr(write_ptr),
        .wr_data(in_data),
        .rd_en  (read),
        .rd_addr(read_ptr),
        .rd_data(ram_data)
    );

    // words in the ram, fetches on their way and words in the slots
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stored <= '0;
        arriving <= 1'b0;
        held <= '0;
      end else if (clear) begin
        stored <= '0;
        arriving <= 1'b0;
        held <= '0;
      end else begin
        if (write != read) begin
          stored <= write ? stored + 1'b1 : stored - 1'b1;
        end
        arriving <= read;
        held <= held + 2'(arriving) + 2'(bypass) - 2'(pop);
      end
    end

    // slot 0 is the head. a fetched word lands behind the last held one and a bypassed push
    // behind that, because the fetch is always the older of the two.
    assign fill   = held - 2'(pop);
    assign behind = fill + 2'(arriving);

    for (genvar index = 0; index < SLOTS; index++) begin : g_slot
      logic [WIDTH-1:0] next;

      if (index < SLOTS - 1) begin : g_shift
        assign next = slot[index+1];
      end else begin : g_last
        assign next = slot[index];
      end

      always_ff @(posedge clk) begin
        if (arriving && (fill == 2'(index))) begin
          slot[index] <= ram_data;
        end else if (bypass && (behind == 2'(index))) begin
          slot[index] <= in_data;
        end else if (pop) begin
          slot[index] <= next;
        end
      end
    end
  end

endmodule
