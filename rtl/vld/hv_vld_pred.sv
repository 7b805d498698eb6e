module hv_vld_pred (
    input  logic [15:0]      window,
    output logic [ 5:0]      mode_bits,
    output logic [ 3:0]      mode_flag,
    output logic [ 3:0][2:0] mode_rem
);

  // four prediction mode elements, each a flag or a flag and three bits, matched against the
  // sixteen flag patterns so that no element waits for the length of the one before
  always_comb begin
    mode_bits = '0;
    mode_flag = '0;
    mode_rem  = '0;
    for (int pattern = 0; pattern < 16; pattern++) begin
      int offset;
      logic match;
      logic [3:0][2:0] rem;
      offset = 0;
      match = 1'b1;
      rem = '0;
      for (int member = 0; member < 4; member++) begin
        match = match && (window[15-offset] == pattern[member]);
        if (!pattern[member]) begin
          rem[member] = window[14-offset-:3];
        end
        offset = offset + (pattern[member] ? 1 : 4);
      end
      if (match) begin
        mode_bits = mode_bits | 6'(offset);
        mode_flag = mode_flag | 4'(pattern);
        mode_rem  = mode_rem | rem;
      end
    end
  end

endmodule
