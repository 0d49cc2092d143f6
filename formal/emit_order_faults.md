# Emit order faults

Every fault is a deliberate change of one or two lines in the emit RTL. A fault of two lines has a
row for each line under the same id. `make formal-emit-faults` applies each fault to its own copy
of `rtl/` and runs the order proof and the emit unit testbench there. A fault that breaks order is
caught only if the order proof does not pass and the order checker fails in the testbench. E5 stops
every ID stack read of a hit at slot 0, so emission stalls at the first ring wrap that puts a hit
there. The order proof is a safety proof and passes on it, so for E5 the response proof also runs,
and E5 is caught only if the response proof does not pass and the order checker's response_in_time
assertion fails in the testbench.

| id | file:line | old text | new text | breaks |
|---|---|---|---|---|
| E1 | rtl/hrl_emit_read.sv:234 | `walker_addr <= walker_addr - 1'b1;` | `walker_addr <= walker_addr + 1'b1;` | hit order |
| E2 | rtl/hrl_emit_read.sv:206 | `read_end_s1    <= (walker_left == HIT_COUNT_W'(1)) && !walker_second;` | `read_end_s1    <= (walker_left == HIT_COUNT_W'(2)) && !walker_second;` | record after the last hit |
| E3 | rtl/hrl_emit_read.sv:156 | `assign frame_finished = frames_read_valid && (walker_cluster == frames_read_head.clusters);` | `assign frame_finished = frames_read_valid;` | frame order |
| E4 | rtl/hrl_emit_read.sv:391 | `assign issue_hit = beat_credit && !item_empty && !item_head.frame_end && !record_phase;` | `logic skip_hit; assign skip_hit = beat_credit && !item_empty && !item_head.frame_end && !record_phase && beat_index == '0 && item_count >= ITEM_COUNT_W'(2) && !item_head.cluster_end && item_head.ptr.words < HIT_WORDS_W'(HIT_WORDS_MAX) && u_item_fifo.entries[u_item_fifo.read_ptr + 1'b1].hit && u_item_fifo.entries[u_item_fifo.read_ptr + 1'b1].ptr.start.segment == item_head.ptr.start.segment && {1'b0, u_item_fifo.entries[u_item_fifo.read_ptr + 1'b1].ptr.start.offset} == {1'b0, item_head.ptr.start.offset} + (SEGMENT_ADDR_W + 1)'(item_head.ptr.words); assign issue_hit = beat_credit && !item_empty && !item_head.frame_end && !record_phase && !skip_hit;` | adjacent hits |
| E4 | rtl/hrl_emit_read.sv:395 | `assign item_pop     = (issue_hit && hit_last && !item_head.cluster_end)` | `assign item_pop     = skip_hit \|\| (issue_hit && hit_last && !item_head.cluster_end)` | adjacent hits |
| E5 | rtl/hrl_emit_read.sv:173 | `read_idstack_req = item_room;` | `read_idstack_req = item_room && (walker_addr != '0);` | response |
| E5 | rtl/hrl_emit_read.sv:176 | `read_idstack_req  = item_room && (walker_next != stack_read_progress.stack_end);` | `read_idstack_req  = item_room && (walker_next != stack_read_progress.stack_end) && (walker_next != '0);` | response |
