# Emit order faults

Every row is a deliberate one-line fault in the emit RTL. `make formal-emit-faults` applies each
row to its own copy of `rtl/` and runs the order proof and the emit unit testbench there. A row is
caught only if the proof does not pass and the order checker fails in the testbench.

| id | file:line | old text | new text | breaks |
|---|---|---|---|---|
| E1 | rtl/hrl_emit_read.sv:234 | `walker_addr <= walker_addr - 1'b1;` | `walker_addr <= walker_addr + 1'b1;` | hit order |
| E2 | rtl/hrl_emit_read.sv:206 | `read_end_s1    <= (walker_left == HIT_COUNT_W'(1)) && !walker_second;` | `read_end_s1    <= (walker_left == HIT_COUNT_W'(2)) && !walker_second;` | record after the last hit |
| E3 | rtl/hrl_emit_read.sv:156 | `assign frame_finished = frames_read_valid && (walker_cluster == frames_read_head.clusters);` | `assign frame_finished = frames_read_valid;` | frame order |
