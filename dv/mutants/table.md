# Mutants

Every row below is a deliberate one-line fault in the RTL. The rows were drawn by
`dv/mutants/draw.py --seed hrl-mutants-1`, which picks the lines with `shuf` from a seeded random
source and the fault from a fixed list of operators, and classifies each line as control or
datapath. `make mutants` applies each row to its own copy of `rtl/` and runs the named test case
there. A row is removed only when it does not build or its line is gone. Later draws only add
rows.

| id | file:line | old text | new text | kind | test |
|---|---|---|---|---|---|
| M01 | rtl/hrl_emit_read.sv:422 | `assign issue_any = issue_hit \|\| issue_record \|\| issue_frame;` | `assign issue_any = 1'b0;` | control | F/smoke |
| M02 | rtl/hrl_pend.sv:51 | `assign clear_hit_s0 = walk_pend_clear_en && (clear_group_s0 == GROUP_IDX_W'(group));` | `assign clear_hit_s0 = 1'b1;` | control | F/random_mix |
| M03 | rtl/hrl_ingest_parse.sv:253 | `hit_keep_next = hit_valid_next && (frame_complete_s1 != HitLimit);` | `hit_keep_next = hit_valid_next \|\| (frame_complete_s1 != HitLimit);` | control | F/formats |
| M04 | rtl/hrl_emit_axis.sv:82 | `out_last <= read_axis_valid && read_axis_side.frame_last;` | `out_last <= read_axis_valid \|\| read_axis_side.frame_last;` | control | F/smoke |
| M05 | rtl/hrl_emit_stack.sv:148 | `if (walk_emit_frame_end) begin` | `if (!(walk_emit_frame_end)) begin` | control | F/smoke |
| M06 | rtl/hrl_walk.sv:287 | `if (first_onehot[index]) begin` | `if (!(first_onehot[index])) begin` | control | F/topologies |
| M07 | rtl/hrl_emit_stack.sv:368 | `cluster_count  <= entry_s1 ? HIT_COUNT_W'(1) : cluster_count + 1'b1;` | `cluster_count  <= entry_s1 ? HIT_COUNT_W'(1) : cluster_count + 1'b0;` | control | F/topologies |
| M08 | rtl/hrl_emit_stack.sv:270 | `header_write_s1 <= walk_emit_hit_valid && walk_emit_hit.end_first;` | `header_write_s1 <= walk_emit_hit_valid \|\| walk_emit_hit.end_first;` | control | F/topologies |
| M09 | rtl/hrl_walk.sv:363 | `assign end_first = slot_hit_s0.side == SIDE_FIRST && !neighbor_found_s3;` | `assign end_first = slot_hit_s0.side == SIDE_FIRST && neighbor_found_s3;` | control | F/topologies |
| M10 | rtl/hrl_emit_stack.sv:304 | `if (hit_write_s1 && hit_ebuf_s1 == 1'(ebuf)) begin` | `if (hit_write_s1) begin` | control | F/random_mix |
| M11 | rtl/hrl_hitbuf.sv:97 | `ptr_req.we = 1'b1;` | `ptr_req.we = 1'b0;` | control | F/smoke |
| M12 | rtl/hrl_walk.sv:186 | `assign row_down_ok = slot_hit_s0.position.channel != '0;` | `assign row_down_ok = slot_hit_s0.position.channel == '0;` | control | F/corners |
| M13 | rtl/hrl_ctl_regs.sv:148 | `read_data_s1 <= (mapped_s0 && !pwrite) ? read_data_s0 : '0;` | `read_data_s1 <= (mapped_s0 && pwrite) ? read_data_s0 : '0;` | control | F/regs |
| M14 | rtl/hrl_ctl.sv:341 | `if (walk_ctl_frame_take) begin` | `if (!(walk_ctl_frame_take)) begin` | control | F/smoke |
| M15 | rtl/hrl_ctl.sv:339 | `ebuf_busy_s0[emit_ctl_frame_ebuf] = 1'b0;` | `ebuf_busy_s0[emit_ctl_frame_ebuf] = 1'b1;` | control | F/random_mix |
| M16 | rtl/hrl_ingest_commit.sv:149 | `assign ingest_store_cell_ctx = valid_c1 ? ctx_c1 : commit_ctx_c0;` | `assign ingest_store_cell_ctx = 1'b1;` | datapath | F/topologies |
| M17 | rtl/hrl_ingest_parse.sv:208 | `assign header_words_s1 = HIT_WORDS_W'(((COUNT_W + 1)'(header_s1.count) + (COUNT_W + 1)'(3)) >> 2) + 1'b1;` | `assign header_words_s1 = HIT_WORDS_W'(((COUNT_W + 1)'(header_s1.count) + (COUNT_W + 1)'(3)) >> 2) + 1'b0;` | datapath | F/smoke |
| M18 | rtl/hrl_emit_read.sv:239 | `walker_next   <= walker_header + STACK_ADDR_W'(rdata_s1.header.first_length) + 1'b1;` | `walker_next   <= walker_header - STACK_ADDR_W'(rdata_s1.header.first_length) + 1'b1;` | datapath | F/topologies |
| M19 | rtl/hrl_walk.sv:191 | `assign row_bin_ok[0] = 1'b1;` | `assign row_bin_ok[0] = 1'b0;` | datapath | F/topologies |
| M20 | rtl/hrl_ingest_parse.sv:273 | `first_sample_next = 1'b0;` | `first_sample_next = 1'b1;` | datapath | F/random_mix |
| M21 | rtl/hrl_ctl_regs.sv:116 | `mapped_s0 = 1'b1;` | `mapped_s0 = 1'b0;` | datapath | F/regs |
| M22 | rtl/hrl_emit_read.sv:496 | `assign emit_hitbuf_word_addr = item_head.ptr.start + SLOT_ADDR_W'(beat_index);` | `assign emit_hitbuf_word_addr = item_head.ptr.start - SLOT_ADDR_W'(beat_index);` | datapath | F/smoke |
| M23 | rtl/hrl_emit_stack.sv:253 | `stack_top <= walk_emit_hit.entry ? stack_top + (STACK_ADDR_W + 1)'(2) : stack_top + 1'b1;` | `stack_top <= walk_emit_hit.entry ? stack_top - (STACK_ADDR_W + 1)'(2) : stack_top + 1'b1;` | datapath | F/topologies |
| M24 | rtl/hrl_ingest_parse.sv:478 | `assign parse_queue_row.collision = 1'b0;` | `assign parse_queue_row.collision = 1'b1;` | datapath | F/corners |
| M25 | rtl/hrl_walk.sv:291 | `second_cell = second_cell \| neighbor_cell[index];` | `second_cell = second_cell & neighbor_cell[index];` | datapath | F/topologies |
| M26 | rtl/hrl_emit_read.sv:361 | `assign prefetch_clusters = stack_read_status[prefetch_frames[0]].clusters;` | `assign prefetch_clusters = stack_read_status[prefetch_frames[1]].clusters;` | datapath | F/random_mix |
| M27 | rtl/hrl_ingest_parse.sv:389 | `pair_sum_s2[pair] <= PairSumW'(sample_low) + PairSumW'(sample_high);` | `pair_sum_s2[pair] <= PairSumW'(sample_low) - PairSumW'(sample_high);` | datapath | F/smoke |
| M28 | rtl/hrl_emit_stack.sv:362 | `sum_bin_lo_s1 = {1'b0, entry_s1 ? '0 : moment_bin_lo} + {1'b0, product_bin_s1[MOMENT_LO_W-1:0]};` | `sum_bin_lo_s1 = {1'b1, entry_s1 ? '0 : moment_bin_lo} + {1'b0, product_bin_s1[MOMENT_LO_W-1:0]};` | datapath | F/topologies |
| M29 | rtl/hrl_walk.sv:233 | `assign walk_store_cell_ctx = slot_hit_s0.ctx;` | `assign walk_store_cell_ctx = 1'b0;` | datapath | F/random_mix |
| M30 | rtl/hrl_emit_stack.sv:369 | `cluster_charge <= (entry_s1 ? '0 : cluster_charge) + CLUSTER_CHARGE_W'(charge_s1);` | `cluster_charge <= (entry_s1 ? '0 : cluster_charge) - CLUSTER_CHARGE_W'(charge_s1);` | datapath | F/smoke |
