#!/usr/bin/env python3
import os
import sys
from pathlib import Path

# a leaf netlist made with MODE = argv[2] and its record, and a top whose black box has MODE 1
folder = Path(sys.argv[1])
made = sys.argv[2]
leaf = folder / "leaf"
leaf.mkdir(parents=True, exist_ok=True)

(leaf / "hv_params.v").write_text(f"""module hv_params_probe();
  hv_leaf #(
    .MODE(1'b{made})
  ) unit (
  );
endmodule
""")
(leaf / "1_2_yosys.v").write_text("""module hv_leaf(clk, d, q);
  input clk;
  input d;
  output q;
  DFFHQNx1_ASAP7_75t_R flop (
    .CLK(clk),
    .D(d),
    .QN(q)
  );
endmodule
""")
(folder / "top.v").write_text("""module hv_pair(clk, d, q);
  input clk;
  input d;
  output q;
  hv_leaf #(
    .MODE(1'b1)
  ) u_leaf (
    .clk(clk),
    .d(d),
    .q(q)
  );
endmodule
""")

# the flow writes the record before the netlist
record_time = os.stat(leaf / "hv_params.v").st_mtime
os.utime(leaf / "1_2_yosys.v", (record_time + 1, record_time + 1))
