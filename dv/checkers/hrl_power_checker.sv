module hrl_power_checker
  import hrl_pkg::*;
  import hrl_emit_pkg::STACK_BANKS;
#(
    parameter build_e BUILD = BUILD_F
) (
    input logic clk,
    input logic rst_sync_n,
    input logic ingest_store_row_en,
    input logic ingest_ctl_fill_done,
    input logic walk_ctl_release,
    input logic [NUM_CTX-1:0] walk_pend_clear_en
);

  int unsigned common_bits;
  longint unsigned common_loaded_sum;
  int unsigned build_bits;
  longint unsigned build_loaded_sum;
  longint unsigned cycles;
  longint unsigned fill_accesses;
  longint unsigned fill_hits;
  longint unsigned walk_accesses;
  longint unsigned walk_hits;
  longint unsigned fill_frame_accesses;
  longint unsigned fill_frame_hits;
  longint unsigned walk_frame_accesses;
  longint unsigned walk_frame_hits;

  // filled in by the payload checker in F
  int unsigned hitbuf_bits;
  longint unsigned hitbuf_loaded_sum;

  logic [NUM_CTX-1:0][NUM_BANKS-1:0] bank_en;
  logic [NUM_CTX-1:0][NUM_BANKS-1:0] bank_we;

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      assign bank_en[ctx][bank] = u_loop.u_idstore.g_ctx[ctx].g_bank[bank].u_bank.en;
      assign bank_we[ctx][bank] = u_loop.u_idstore.g_ctx[ctx].g_bank[bank].u_bank.we;
    end
  end

  task automatic add(inout int unsigned flops, inout int unsigned loaded, input int unsigned width,
                     input logic enable);
    flops += width;
    if (enable) begin
      loaded += width;
    end
  endtask

  // a push loads one entry
  task automatic add_fifo(inout int unsigned flops, inout int unsigned loaded,
                          input int unsigned width, input int unsigned depth, input logic push);
    flops += width;
    if (push) begin
      loaded += width / depth;
    end
  endtask

  // The read flag of the RAM wrapper loads every cycle. The row select and the held read data
  // load in the cycle after a read and are counted at the read.
  task automatic add_ram(inout int unsigned flops, inout int unsigned loaded,
                         input int unsigned flag_bits, input int unsigned read_bits, input logic en,
                         input logic we);
    add(flops, loaded, flag_bits, 1'b1);
    add(flops, loaded, read_bits, en && !we);
  endtask

  // pend and encoder, behind the clock gate of each context
  task automatic add_pend(inout int unsigned flops, inout int unsigned loaded);
    for (
        int unsigned group = 0; group < $bits(u_loop.g_pend[0].u_pend.group_load_s0); group++
    ) begin
      add(flops, loaded, $bits(u_loop.g_pend[0].u_pend.pend_s1[0]),
          u_loop.g_pend[0].u_pend.ctl_pend_gate_en && u_loop.g_pend[0].u_pend.group_load_s0[group]);
      add(flops, loaded, $bits(u_loop.g_pend[1].u_pend.pend_s1[0]),
          u_loop.g_pend[1].u_pend.ctl_pend_gate_en && u_loop.g_pend[1].u_pend.group_load_s0[group]);
      add(flops, loaded, $bits(u_loop.g_pend[0].u_pend.u_enc.level1_s2[0]),
          u_loop.g_pend[0].u_pend.ctl_pend_gate_en
          && u_loop.g_pend[0].u_pend.u_enc.group_changed_s1[group]);
      add(flops, loaded, $bits(u_loop.g_pend[1].u_pend.u_enc.level1_s2[0]),
          u_loop.g_pend[1].u_pend.ctl_pend_gate_en
          && u_loop.g_pend[1].u_pend.u_enc.group_changed_s1[group]);
    end
    add(flops, loaded, $bits(u_loop.g_pend[0].u_pend.u_enc.group_changed_s1) + $bits(
        u_loop.g_pend[0].u_pend.u_enc.level1_load_s2), u_loop.g_pend[0].u_pend.ctl_pend_gate_en);
    add(flops, loaded, $bits(u_loop.g_pend[1].u_pend.u_enc.group_changed_s1) + $bits(
        u_loop.g_pend[1].u_pend.u_enc.level1_load_s2), u_loop.g_pend[1].u_pend.ctl_pend_gate_en);
    add(flops, loaded, $bits(u_loop.g_pend[0].u_pend.u_enc.level2_s3),
        u_loop.g_pend[0].u_pend.ctl_pend_gate_en && u_loop.g_pend[0].u_pend.u_enc.level1_load_s2);
    add(flops, loaded, $bits(u_loop.g_pend[1].u_pend.u_enc.level2_s3),
        u_loop.g_pend[1].u_pend.ctl_pend_gate_en && u_loop.g_pend[1].u_pend.u_enc.level1_load_s2);
  endtask

  // cell banks, hit tables, init and scrub
  task automatic add_idstore(inout int unsigned flops, inout int unsigned loaded);
    int unsigned bank_flag_bits;
    int unsigned bank_read_bits;
    bank_flag_bits = $bits(u_loop.u_idstore.g_ctx[0].g_bank[0].u_bank.g_macro.read_s1);
    bank_read_bits = $bits(u_loop.u_idstore.g_ctx[0].g_bank[0].u_bank.g_macro.row_sel_s1) +
        $bits(u_loop.u_idstore.g_ctx[0].g_bank[0].u_bank.g_macro.rdata_hold_s1);

    add(flops, loaded, $bits(u_loop.u_idstore.init_busy_s1), 1'b1);
    add(flops, loaded, $bits(u_loop.u_idstore.init_write_s1),
        u_loop.u_idstore.init_write_s1 != u_loop.u_idstore.init_busy_s1);
    add(flops, loaded, $bits(u_loop.u_idstore.init_addr_s1), u_loop.u_idstore.init_write_s1);
    add(flops, loaded, $bits(u_loop.u_idstore.walk_row_ctx_s1), u_loop.u_idstore.walk_store_row_en);

    // scrub
    add(flops, loaded, $bits(u_loop.u_idstore.u_scrub.read_active_s1) + $bits(
        u_loop.u_idstore.u_scrub.row_valid_s2) + $bits(u_loop.u_idstore.u_scrub.row_last_s2
        ) + $bits(u_loop.u_idstore.u_scrub.clear_s3) + $bits(u_loop.u_idstore.u_scrub.clear_last_s3
        ) + $bits(u_loop.u_idstore.u_scrub.done_s4), 1'b1);
    add(flops, loaded, $bits(u_loop.u_idstore.u_scrub.ctx_s1) + $bits(
        u_loop.u_idstore.u_scrub.last_row_s1), u_loop.u_idstore.u_scrub.ctl_store_scrub_start);
    add(flops, loaded, $bits(u_loop.u_idstore.u_scrub.row_s1),
        u_loop.u_idstore.u_scrub.ctl_store_scrub_start || u_loop.u_idstore.u_scrub.read_active_s1);
    add(flops, loaded, $bits(u_loop.u_idstore.u_scrub.clear_bank_s3) + $bits(
        u_loop.u_idstore.u_scrub.clear_addr_s3), u_loop.u_idstore.u_scrub.row_valid_s2);

    // RAMs
    for (int unsigned ctx = 0; ctx < NUM_CTX; ctx++) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        add_ram(flops, loaded, bank_flag_bits, bank_read_bits, bank_en[ctx][bank],
                bank_we[ctx][bank]);
      end
    end
    add_ram(flops, loaded, $bits(u_loop.u_idstore.g_ctx[0].u_hit_table.g_macro.read_s1), $bits(
            u_loop.u_idstore.g_ctx[0].u_hit_table.g_macro.row_sel_s1) + $bits(
            u_loop.u_idstore.g_ctx[0].u_hit_table.g_macro.rdata_hold_s1),
            u_loop.u_idstore.g_ctx[0].u_hit_table.en, u_loop.u_idstore.g_ctx[0].u_hit_table.we);
    add_ram(flops, loaded, $bits(u_loop.u_idstore.g_ctx[1].u_hit_table.g_macro.read_s1), $bits(
            u_loop.u_idstore.g_ctx[1].u_hit_table.g_macro.row_sel_s1) + $bits(
            u_loop.u_idstore.g_ctx[1].u_hit_table.g_macro.rdata_hold_s1),
            u_loop.u_idstore.g_ctx[1].u_hit_table.en, u_loop.u_idstore.g_ctx[1].u_hit_table.we);
  endtask

  // parse, commit queue and commit
  task automatic add_ingest(inout int unsigned flops, inout int unsigned loaded);
    add(flops, loaded, $bits(u_ingest.u_parse.ready_s1) + $bits(u_ingest.u_parse.word_valid_s1
        ) + $bits(u_ingest.u_parse.ingest_ctl_frame_in), 1'b1);
    add(flops, loaded, $bits(u_ingest.u_parse.input_first) + $bits(u_ingest.u_parse.word_data_s1
        ) + $bits(u_ingest.u_parse.word_last_s1), u_ingest.u_parse.input_fire);
    add(flops, loaded, $bits(u_ingest.u_parse.frame_cfg_s1),
        u_ingest.u_parse.input_fire && u_ingest.u_parse.input_first);
    add(flops, loaded, $bits(u_ingest.u_parse.parse_state_s1) + $bits(
        u_ingest.u_parse.samples_left_s1) + $bits(u_ingest.u_parse.first_sample_s1) + $bits(
        u_ingest.u_parse.hit_valid_s1) + $bits(u_ingest.u_parse.hit_keep_s1) + $bits(
        u_ingest.u_parse.frame_complete_s1) + $bits(u_ingest.u_parse.frame_parsed_s1) + $bits(
        u_ingest.u_parse.frame_dropped_s1) + $bits(u_ingest.u_parse.frame_overflow_s1) + $bits(
        u_ingest.u_parse.frame_abort_s1) + $bits(u_ingest.u_parse.frame_format_s1),
        u_ingest.u_parse.word_valid_s1);
    add(flops, loaded, $bits(u_ingest.u_parse.hit_channel_s1) + $bits(u_ingest.u_parse.hit_bin_s1
        ) + $bits(u_ingest.u_parse.hit_start_s1) + $bits(u_ingest.u_parse.hit_words_s1),
        u_ingest.u_parse.header_load_s1);

    // sums and peaks
    add(flops, loaded, $bits(u_ingest.u_parse.sample_valid_s2) + $bits(
        u_ingest.u_parse.sample_valid_s3), 1'b1);
    add(flops, loaded, $bits(u_ingest.u_parse.pair_sum_s2) + $bits(u_ingest.u_parse.pair_max_s2
        ) + $bits(u_ingest.u_parse.first_sample_s2), u_ingest.u_parse.sample_word_s1);
    add(flops, loaded, $bits(u_ingest.u_parse.word_sum_s3) + $bits(u_ingest.u_parse.word_max_s3
        ) + $bits(u_ingest.u_parse.first_sample_s3), u_ingest.u_parse.sample_valid_s2);
    add(flops, loaded, $bits(u_ingest.u_parse.charge_sum_s4) + $bits(u_ingest.u_parse.peak_max_s4),
        u_ingest.u_parse.sample_valid_s3);

    // queue entry pipeline
    add(flops, loaded, $bits(u_ingest.u_parse.push_s2) + $bits(u_ingest.u_parse.push_s3), 1'b1);
    add(flops, loaded, $bits(u_ingest.u_parse.hit_s2) + $bits(u_ingest.u_parse.frame_end_s2),
        u_ingest.u_parse.push_s1);
    add(flops, loaded, $bits(u_ingest.u_parse.hit_s3) + $bits(u_ingest.u_parse.frame_end_s3),
        u_ingest.u_parse.push_s2);
    add(flops, loaded, $bits(u_ingest.u_parse.channel_s2) + $bits(u_ingest.u_parse.bin_s2) + $bits(
        u_ingest.u_parse.ptr_s2), u_ingest.u_parse.hit_done_s1);
    add(flops, loaded, $bits(u_ingest.u_parse.summary_s2), u_ingest.u_parse.frame_end_s1);
    add(flops, loaded, $bits(u_ingest.u_parse.channel_s3) + $bits(u_ingest.u_parse.bin_s3) + $bits(
        u_ingest.u_parse.ptr_s3), u_ingest.u_parse.push_s2 && u_ingest.u_parse.hit_s2);
    add(flops, loaded, $bits(u_ingest.u_parse.summary_s3),
        u_ingest.u_parse.push_s2 && u_ingest.u_parse.frame_end_s2);
    add(flops, loaded, $bits(u_ingest.u_parse.push_s4),
        u_ingest.u_parse.entry_load_s3 || u_ingest.u_parse.push_s4);
    add(flops, loaded, $bits(u_ingest.u_parse.end_held_s4),
        u_ingest.u_parse.end_hold_s3 || u_ingest.u_parse.end_held_s4);
    add(flops, loaded, $bits(u_ingest.u_parse.entry_s4), u_ingest.u_parse.entry_load_s3);
    add(flops, loaded, $bits(u_ingest.u_parse.end_summary_s4), u_ingest.u_parse.end_hold_s3);

    // commit queue
    add(flops, loaded, $bits(u_ingest.u_queue.write_index), u_ingest.u_queue.ram_write);
    add(flops, loaded, $bits(u_ingest.u_queue.read_index), u_ingest.u_queue.ram_read);
    add(flops, loaded, $bits(u_ingest.u_queue.read_s1),
        u_ingest.u_queue.ram_read || u_ingest.u_queue.read_s1);
    add(flops, loaded, $bits(u_ingest.u_queue.head_count),
        u_ingest.u_queue.pop || u_ingest.u_queue.arrive);
    add(flops, loaded, $bits(u_ingest.u_queue.count),
        u_ingest.u_queue.push != u_ingest.u_queue.pop);
    add(flops, loaded, $bits(u_ingest.u_queue.head_entries[0]), u_ingest.u_queue.head_load[0]);
    add(flops, loaded, $bits(u_ingest.u_queue.head_entries[1]), u_ingest.u_queue.head_load[1]);
    add_ram(flops, loaded, $bits(u_ingest.u_queue.g_bank[0].u_bank.g_macro.read_s1), $bits(
            u_ingest.u_queue.g_bank[0].u_bank.g_macro.row_sel_s1) + $bits(
            u_ingest.u_queue.g_bank[0].u_bank.g_macro.rdata_hold_s1),
            u_ingest.u_queue.g_bank[0].u_bank.en, u_ingest.u_queue.g_bank[0].u_bank.we);
    add_ram(flops, loaded, $bits(u_ingest.u_queue.g_bank[1].u_bank.g_macro.read_s1), $bits(
            u_ingest.u_queue.g_bank[1].u_bank.g_macro.row_sel_s1) + $bits(
            u_ingest.u_queue.g_bank[1].u_bank.g_macro.rdata_hold_s1),
            u_ingest.u_queue.g_bank[1].u_bank.en, u_ingest.u_queue.g_bank[1].u_bank.we);

    // commit
    add(flops, loaded, $bits(u_ingest.u_commit.ingest_ctl_fill_req) + $bits(
        u_ingest.u_commit.valid_c1) + $bits(u_ingest.u_commit.write_sel_c1) + $bits(
        u_ingest.u_commit.ingest_ctl_fill_done), 1'b1);
    add(flops, loaded, $bits(u_ingest.u_commit.ctx_granted_c0),
        u_ingest.u_commit.ctl_ingest_fill_grant || u_ingest.u_commit.end_c0);
    add(flops, loaded, $bits(u_ingest.u_commit.commit_ctx_c0), u_ingest.u_commit.end_c0);
    add(flops, loaded, $bits(u_ingest.u_commit.committed_c0), u_ingest.u_commit.commit_queue_pop);
    add(flops, loaded, $bits(u_ingest.u_commit.ctx_c1) + $bits(u_ingest.u_commit.number_c1) + $bits(
        u_ingest.u_commit.hit_c1), u_ingest.u_commit.read_c0);
    add(flops, loaded, $bits(u_ingest.u_commit.ingest_ctl_fill_summary), u_ingest.u_commit.end_c0);
  endtask

  // walk
  task automatic add_walk(inout int unsigned flops, inout int unsigned loaded);
    add(flops, loaded, $bits(u_loop.u_walk.up_cell_s2),
        u_loop.u_walk.slot_access && u_loop.u_walk.phase_c1);
    add(flops, loaded, $bits(u_loop.u_walk.frame_last_s2), u_loop.u_walk.phase_c1);
    add(flops, loaded, $bits(u_loop.u_walk.neighbor_found_s3) + $bits(u_loop.u_walk.return_ok_s3),
        u_loop.u_walk.phase_c2);
    add(flops, loaded, $bits(u_loop.u_walk.bank_gate_s0),
        u_loop.u_walk.slot_load || u_loop.u_walk.phase_c0 || u_loop.u_walk.phase_c1);
    add(flops, loaded, $bits(u_loop.u_walk.neighbor_cell_s3), u_loop.u_walk.phase_c2);
    add(flops, loaded, $bits(u_loop.u_walk.return_cell_s3),
        u_loop.u_walk.phase_c2 && u_loop.u_walk.slot_busy);
    add(flops, loaded, $bits(u_loop.u_walk.return_valid_s3),
        u_loop.u_walk.phase_c2 && u_loop.u_walk.slot_busy && u_loop.u_walk.slot_hit_s0.entry);
    add(flops, loaded, $bits(u_loop.u_walk.visited_s1),
        u_loop.u_walk.slot_busy && u_loop.u_walk.phase_c0);
    add(flops, loaded, $bits(u_loop.u_walk.next_kind_s4) + $bits(u_loop.u_walk.frame_done_s4
        ) + $bits(u_loop.u_walk.next_s4), u_loop.u_walk.idle_start || u_loop.u_walk.phase_c3);
    add(flops, loaded, $bits(u_loop.u_walk.hit_valid_s4), 1'b1);
    add(flops, loaded, $bits(u_loop.u_walk.hit_s4),
        u_loop.u_walk.phase_c3 && u_loop.u_walk.slot_valid_s0);
    add(flops, loaded, $bits(u_loop.u_walk.slot_valid_s0) + $bits(u_loop.u_walk.slot_hit_s0),
        u_loop.u_walk.slot_load);
    add(flops, loaded, $bits(u_loop.u_walk.state) + $bits(u_loop.u_walk.phase) + $bits(
        u_loop.u_walk.active_s0), 1'b1);
    add(flops, loaded, $bits(u_loop.u_walk.frame_s0), u_loop.u_walk.frame_take);
    add(flops, loaded, $bits(u_loop.u_walk.take_s0) + $bits(u_loop.u_walk.release_s0) + $bits(
        u_loop.u_walk.frame_end_s0) + $bits(u_loop.u_walk.frame_start_s1), 1'b1);
    add(flops, loaded, $bits(u_loop.u_walk.release_ctx_s0),
        u_loop.u_walk.idle_pass || (u_loop.u_walk.phase_c4 && u_loop.u_walk.frame_done_s4));
  endtask

  // walk side of emit, frame queue, divider and emitter
  task automatic add_emit(inout int unsigned flops, inout int unsigned loaded);
    add(flops, loaded, $bits(u_emit.u_stack.frames_started), u_emit.u_stack.walk_emit_frame_start);
    add(flops, loaded, $bits(u_emit.u_stack.frames_ended), u_emit.u_stack.walk_emit_frame_end);
    add(flops, loaded, $bits(u_emit.u_stack.walk_desc), u_emit.u_stack.walk_emit_frame_start);
    add(flops, loaded, $bits(u_emit.u_stack.walk_clusters),
        u_emit.u_stack.walk_emit_frame_start
        || (u_emit.u_stack.walk_emit_hit_valid && u_emit.u_stack.walk_emit_hit.entry));
    add(flops, loaded, $bits(u_emit.u_stack.summary_push_s1),
        u_emit.u_stack.walk_emit_frame_end || u_emit.u_stack.summary_push_s1);
    add(flops, loaded, $bits(u_emit.u_stack.summary_s1), u_emit.u_stack.walk_emit_frame_end);
    add(flops, loaded, $bits(u_emit.u_stack.acc_valid_s1) + $bits(u_emit.u_stack.acc_valid_s2
        ) + $bits(u_emit.u_stack.finish_s3), 1'b1);
    add(flops, loaded, $bits(u_emit.u_stack.entry_s1) + $bits(u_emit.u_stack.end_cluster_s1
        ) + $bits(u_emit.u_stack.collision_s1) + $bits(u_emit.u_stack.charge_s1) + $bits(
        u_emit.u_stack.peak_s1) + $bits(u_emit.u_stack.channel_s1) + $bits(u_emit.u_stack.bin_s1
        ) + $bits(u_emit.u_stack.product_channel_s1) + $bits(u_emit.u_stack.product_bin_s1),
        u_emit.u_stack.walk_emit_hit_valid);
    add(flops, loaded, $bits(u_emit.u_stack.cluster_count) + $bits(u_emit.u_stack.cluster_charge
        ) + $bits(u_emit.u_stack.cluster_peak) + $bits(u_emit.u_stack.cluster_channel_min) + $bits(
        u_emit.u_stack.cluster_channel_max) + $bits(u_emit.u_stack.cluster_bin_min) + $bits(
        u_emit.u_stack.cluster_bin_max) + $bits(u_emit.u_stack.cluster_collision) + $bits(
        u_emit.u_stack.cluster_frame_edge) + $bits(u_emit.u_stack.moment_channel_lo) + $bits(
        u_emit.u_stack.moment_bin_lo) + $bits(u_emit.u_stack.entry_s2) + $bits(
        u_emit.u_stack.end_cluster_s2) + $bits(u_emit.u_stack.carry_channel_s2) + $bits(
        u_emit.u_stack.carry_bin_s2) + $bits(u_emit.u_stack.product_channel_hi_s2) + $bits(
        u_emit.u_stack.product_bin_hi_s2), u_emit.u_stack.acc_valid_s1);
    add(flops, loaded, $bits(u_emit.u_stack.moment_channel_hi) + $bits(u_emit.u_stack.moment_bin_hi
        ), u_emit.u_stack.acc_valid_s2);
    add(flops, loaded, $bits(u_emit.u_stack.charge_zero_s3),
        u_emit.u_stack.acc_valid_s2 && u_emit.u_stack.end_cluster_s2);
    add(flops, loaded, $bits(u_emit.u_stack.record_write_s4), 1'b1);
    add(flops, loaded, $bits(u_emit.u_stack.record_data_s4), u_emit.u_stack.div_valid);
    add(flops, loaded, $bits(u_emit.u_stack.records_written), u_emit.u_stack.record_write_s4);

    add(flops, loaded, $bits(u_emit.u_stack.u_div.step_valid_s) + 1, 1'b1);
    for (int unsigned stage = 0; stage < $size(u_emit.u_stack.u_div.stage_s); stage++) begin
      add(flops, loaded, $bits(u_emit.u_stack.u_div.stage_s[0]),
          u_emit.u_stack.u_div.stage_load[stage]);
    end
    add(flops, loaded, $bits(u_emit.u_stack.u_div.out_quotient),
        u_emit.u_stack.u_div.stage_done[$size(u_emit.u_stack.u_div.stage_s)-1]);

    add(flops, loaded, $bits(u_emit.u_stack.u_side_fifo.write_ptr) + $bits(
        u_emit.u_stack.u_side_fifo.read_ptr) + $bits(u_emit.u_stack.u_side_fifo.count), 1'b1);
    add_fifo(flops, loaded, $bits(u_emit.u_stack.u_side_fifo.entries), $size(
             u_emit.u_stack.u_side_fifo.entries), u_emit.u_stack.u_side_fifo.push);

    // frame queue
    add(flops, loaded, $bits(u_emit.u_frames.write_index), u_emit.u_frames.ram_write);
    add(flops, loaded, $bits(u_emit.u_frames.read_index), u_emit.u_frames.ram_read);
    add(flops, loaded, $bits(u_emit.u_frames.read_s1),
        u_emit.u_frames.ram_read || u_emit.u_frames.read_s1);
    add(flops, loaded, $bits(u_emit.u_frames.head_count),
        u_emit.u_frames.pop || u_emit.u_frames.arrive);
    add(flops, loaded, $bits(u_emit.u_frames.count), u_emit.u_frames.push != u_emit.u_frames.pop);
    add(flops, loaded, $bits(u_emit.u_frames.head_entries[0]), u_emit.u_frames.head_load[0]);
    add(flops, loaded, $bits(u_emit.u_frames.head_entries[1]), u_emit.u_frames.head_load[1]);
    add_ram(flops, loaded, $bits(u_emit.u_frames.g_bank[0].u_bank.g_macro.read_s1), $bits(
            u_emit.u_frames.g_bank[0].u_bank.g_macro.row_sel_s1) + $bits(
            u_emit.u_frames.g_bank[0].u_bank.g_macro.rdata_hold_s1),
            u_emit.u_frames.g_bank[0].u_bank.en, u_emit.u_frames.g_bank[0].u_bank.we);

    // emitter
    add(flops, loaded, $bits(u_emit.u_read.u_item_fifo.write_ptr) + $bits(
        u_emit.u_read.u_item_fifo.read_ptr) + $bits(u_emit.u_read.u_item_fifo.count), 1'b1);
    add_fifo(flops, loaded, $bits(u_emit.u_read.u_item_fifo.entries), $size(
             u_emit.u_read.u_item_fifo.entries), u_emit.u_read.u_item_fifo.push);

    add(flops, loaded, $bits(u_emit.u_read.u_record_fifo.write_ptr) + $bits(
        u_emit.u_read.u_record_fifo.read_ptr) + $bits(u_emit.u_read.u_record_fifo.count), 1'b1);
    add_fifo(flops, loaded, $bits(u_emit.u_read.u_record_fifo.entries), $size(
             u_emit.u_read.u_record_fifo.entries), u_emit.u_read.u_record_fifo.push);
    add(flops, loaded, $bits(u_emit.u_read.prefetch_count), u_emit.u_read.prefetch_issue);
    add(flops, loaded, $bits(u_emit.u_read.prefetch_pending_s1), 1'b1);
    add(flops, loaded, $bits(u_emit.u_read.outstanding) + $bits(u_emit.u_read.beat_index) + $bits(
        u_emit.u_read.beat_in_record) + $bits(u_emit.u_read.beat_valid_s1), 1'b1);
    add(flops, loaded, $bits(u_emit.u_read.beat_payload_s1) + $bits(u_emit.u_read.beat_side_s1),
        u_emit.u_read.issue_any);
    add(flops, loaded, $bits(u_emit.u_read.beat_word_s1),
        u_emit.u_read.issue_record || u_emit.u_read.issue_frame);

    // output
    add(flops, loaded, $bits(u_emit.u_axis.out_valid) + $bits(u_emit.u_axis.out_last),
        u_emit.u_axis.out_load);
    add(flops, loaded, $bits(u_emit.u_axis.out_beat), u_emit.u_axis.out_load);
    add(flops, loaded, $bits(u_emit.u_axis.emit_ctl_frame_done) + $bits(
        u_emit.u_axis.emit_ctl_cluster_sent), 1'b1);
    add(flops, loaded, $bits(u_emit.u_axis.emit_ctl_frame_hits) + $bits(
        u_emit.u_axis.emit_ctl_frame_segments),
        u_emit.u_axis.taken && u_emit.u_axis.out_beat.side.frame_last);
    add(flops, loaded, $bits(u_emit.u_axis.emit_ctl_cluster_collision),
        u_emit.u_axis.taken && u_emit.u_axis.out_beat.side.cluster_last);
    add(flops, loaded, $bits(u_emit.u_axis.u_skid_fifo.write_ptr) + $bits(
        u_emit.u_axis.u_skid_fifo.read_ptr) + $bits(u_emit.u_axis.u_skid_fifo.count), 1'b1);
    add_fifo(flops, loaded, $bits(u_emit.u_axis.u_skid_fifo.entries), $size(
             u_emit.u_axis.u_skid_fifo.entries), u_emit.u_axis.u_skid_fifo.push);

    add_ram(flops, loaded, $bits(u_emit.u_record.g_macro.read_s1), $bits(
            u_emit.u_record.g_macro.row_sel_s1) + $bits(u_emit.u_record.g_macro.rdata_hold_s1),
            u_emit.u_record.en, u_emit.u_record.we);
  endtask

  // sequencing and registers
  task automatic add_ctl(inout int unsigned flops, inout int unsigned loaded);
    add(flops, loaded, $bits(u_ctl.out_of_reset_s1) + $bits(u_ctl.ctx_state_s1) + $bits(
        u_ctl.settle_count_s1), 1'b1);
    for (int unsigned ctx = 0; ctx < NUM_CTX; ctx++) begin
      add(flops, loaded, $bits(u_ctl.frame_desc_s1[0]) + $bits(u_ctl.scrub_rows_s1[0]),
          u_ctl.ingest_ctl_fill_done && (u_ctl.fill_ctx_s0 == 1'(ctx)));
    end
    add(flops, loaded, $bits(u_ctl.scrub_wait_s1) + $bits(u_ctl.scrub_busy_s1) + $bits(
        u_ctl.ctl_store_scrub_start_s1), 1'b1);
    add(flops, loaded, $bits(u_ctl.ctl_store_scrub_ctx_s1) + $bits(u_ctl.ctl_store_scrub_hits_s1),
        u_ctl.scrub_start_s0);
    add(flops, loaded, $bits(u_ctl.ctl_pend_clear_all_s1) + $bits(u_ctl.ctl_ingest_fill_grant_s1),
        1'b1);
    add(flops, loaded, $bits(u_ctl.fill_seq_s1) + $bits(u_ctl.first_frame_s1),
        u_ctl.ingest_ctl_fill_done);
    add(flops, loaded, $bits(u_ctl.walk_ctx_s1), u_ctl.walk_ctl_frame_take);
    add(flops, loaded, $bits(u_ctl.ctl_walk_frame_valid_s1), 1'b1);
    add(flops, loaded, $bits(u_ctl.reserved_hits_s1) + $bits(u_ctl.emit_frames_s1),
        u_ctl.walk_ctl_frame_take || u_ctl.emit_ctl_frame_done);
    add(flops, loaded, $bits(u_ctl.ctl_walk_frame_s1), u_ctl.walk_load_s0);
    for (int unsigned ctx = 0; ctx < NUM_CTX; ctx++) begin
      add(flops, loaded, $bits(u_ctl.drain_count_s1[0]),
          u_ctl.walk_ctl_frame_take || u_ctl.ctx_state_s1[ctx].name() == "CTX_WALK");
    end

    add(flops, loaded, $bits(u_ctl.u_regs.ctrl_s1), 1'b1);
    for (int unsigned counter = 0; counter < $bits(u_ctl.u_regs.count_en_s0); counter++) begin
      add(flops, loaded, $bits(u_ctl.u_regs.count_s1[0]), u_ctl.u_regs.count_en_s0[counter]);
    end
    add(flops, loaded, $bits(u_ctl.u_regs.drain_last_s1), u_ctl.u_regs.walk_regs_drain_valid);
    add(flops, loaded, $bits(u_ctl.u_regs.drain_max_s1), u_ctl.u_regs.drain_max_en_s0);
  endtask

  // enabled flop bits of this cycle, sampled mid-cycle
  always @(negedge clk) begin
    int unsigned flops;
    int unsigned loaded;
    if (rst_sync_n) begin
      flops  = 0;
      loaded = 0;
      add(flops, loaded, $bits(u_ctl.u_reset_sync.release_first_q) + $bits(
          u_ctl.u_reset_sync.release_last_q), 1'b1);
      add(flops, loaded, $bits(u_ctl.u_reset_sync.ready_q), !u_ctl.u_reset_sync.ready_q);
      add_pend(flops, loaded);
      add_idstore(flops, loaded);
      add_ingest(flops, loaded);
      add_walk(flops, loaded);
      add_emit(flops, loaded);
      add_ctl(flops, loaded);
      common_bits = flops;
      common_loaded_sum += longint'(loaded);
      cycles++;
    end
  end

  // Accesses of a frame are added once its fill or walk has ended, so a frame cut short by a
  // reset is left out. The walk release cycle already belongs to the next frame.
  always @(negedge clk) begin
    if (!rst_sync_n) begin
      fill_frame_accesses = 0;
      fill_frame_hits = 0;
      walk_frame_accesses = 0;
      walk_frame_hits = 0;
    end else begin
      if (walk_ctl_release) begin
        walk_accesses += walk_frame_accesses;
        walk_hits += walk_frame_hits;
        walk_frame_accesses = 0;
        walk_frame_hits = 0;
      end
      fill_frame_accesses += longint'($countones(u_loop.u_idstore.fill_cell_req));
      walk_frame_accesses += longint'($countones(u_loop.u_idstore.walk_cell_req));
      fill_frame_hits += longint'(ingest_store_row_en);
      walk_frame_hits += longint'(walk_pend_clear_en != '0);
      if (ingest_ctl_fill_done) begin
        fill_accesses += fill_frame_accesses;
        fill_hits += fill_frame_hits;
        fill_frame_accesses = 0;
        fill_frame_hits = 0;
      end
    end
  end

  // the payload path exists only in F, so its names are resolved in a block of its own
  if (BUILD == BUILD_F) begin : g_payload
    logic [STACK_BANKS-1:0] stack_bank_en;
    logic [STACK_BANKS-1:0] stack_bank_we;
    for (genvar bank = 0; bank < STACK_BANKS; bank++) begin : g_stack_bank
      assign stack_bank_en[bank] = u_emit.g_idstack.g_bank[bank].u_idstack.en;
      assign stack_bank_we[bank] = u_emit.g_idstack.g_bank[bank].u_idstack.we;
    end

    // payload segments of parse, payload writes and the pointer at commit
    task automatic add_ingest_payload(inout int unsigned flops, inout int unsigned loaded);
      add(flops, loaded, $bits(u_ingest.u_parse.write_addr_s1) + $bits(
          u_ingest.u_parse.g_segments.segment_open_s1), u_ingest.u_parse.payload_write_s1);
      add(flops, loaded, $bits(u_ingest.u_parse.g_segments.frame_segments_s1),
          u_ingest.u_parse.frame_end_s1 || u_ingest.u_parse.g_segments.segment_fill_s1);
      add(flops, loaded, $bits(u_ingest.u_parse.g_segments.free_segments_s1),
          u_ingest.u_parse.g_segments.segment_take_s1 || u_ingest.u_parse.ctl_ingest_payload_free);
      add(flops, loaded, $bits(u_ingest.u_parse.g_segments.frame_stored_s1) + $bits(
          u_ingest.u_parse.g_segments.frames_pending_s1) + $bits(
          u_ingest.u_parse.g_segments.frames_stored_s1) + $bits(
          u_ingest.u_parse.ingest_ctl_payload_busy),
          u_ingest.u_parse.payload_write_s1 || u_ingest.u_parse.frame_end_s1 ||
          u_ingest.u_parse.ctl_ingest_payload_free);
      add(flops, loaded, $bits(u_ingest.u_parse.ingest_hitbuf_word_en), 1'b1);
      add(flops, loaded, $bits(u_ingest.u_parse.ingest_hitbuf_word_addr) + $bits(
          u_ingest.u_parse.ingest_hitbuf_word_wdata), u_ingest.u_parse.payload_write_s1);
      add(flops, loaded, $bits(u_ingest.u_commit.g_ptr.ptr_c1), u_ingest.u_commit.read_c0);
    endtask

    // ID stack and payload read walker
    task automatic add_emit_payload(inout int unsigned flops, inout int unsigned loaded);
      add(flops, loaded, $bits(u_emit.u_stack.g_idstack.stack_top) + $bits(
          u_emit.u_stack.g_idstack.header_addr) + $bits(u_emit.u_stack.g_idstack.first_length),
          u_emit.u_stack.walk_emit_hit_valid);
      add(flops, loaded, $bits(u_emit.u_stack.g_idstack.hit_write_s1) + $bits(
          u_emit.u_stack.g_idstack.header_write_s1) + $bits(u_emit.u_stack.g_idstack.header_write_s2
          ), 1'b1);
      add(flops, loaded, $bits(u_emit.u_stack.g_idstack.hit_addr_s1) + $bits(
          u_emit.u_stack.g_idstack.hit_data_s1), u_emit.u_stack.walk_emit_hit_valid);
      add(flops, loaded, $bits(u_emit.u_stack.g_idstack.header_addr_s1) + $bits(
          u_emit.u_stack.g_idstack.header_data_s1),
          u_emit.u_stack.walk_emit_hit_valid && u_emit.u_stack.walk_emit_hit.end_first);
      add(flops, loaded, $bits(u_emit.u_stack.g_idstack.header_addr_s2) + $bits(
          u_emit.u_stack.g_idstack.header_data_s2), u_emit.u_stack.g_idstack.header_write_s1);
      add(flops, loaded, $bits(u_emit.u_stack.g_idstack.stack_end),
          u_emit.u_stack.g_idstack.hit_write_s1);
      add(flops, loaded, $bits(u_emit.u_stack.g_idstack.headers_written),
          u_emit.u_stack.g_idstack.header_write_s2);

      add(flops, loaded, $bits(u_emit.u_read.g_walker.walker_state) + $bits(
          u_emit.u_read.g_walker.walker_frames) + $bits(u_emit.u_read.g_walker.walker_cluster
          ) + $bits(u_emit.u_read.g_walker.walker_headers) + $bits(
          u_emit.u_read.g_walker.walker_header) + $bits(u_emit.u_read.g_walker.walker_addr) + $bits(
          u_emit.u_read.g_walker.walker_next) + $bits(u_emit.u_read.g_walker.walker_left) + $bits(
          u_emit.u_read.g_walker.walker_second) + $bits(u_emit.u_read.g_walker.read_item_s1
          ) + $bits(u_emit.u_read.g_walker.read_second_s1) + $bits(
          u_emit.u_read.g_walker.read_end_s1), 1'b1);
      add(flops, loaded, $bits(u_emit.g_idstack.read_bank_s1),
          u_emit.read_idstack_req && u_emit.idstack_read_grant);

      for (int unsigned bank = 0; bank < STACK_BANKS; bank++) begin
        add_ram(flops, loaded, $bits(u_emit.g_idstack.g_bank[0].u_idstack.g_macro.read_s1), $bits(
                u_emit.g_idstack.g_bank[0].u_idstack.g_macro.row_sel_s1) + $bits(
                u_emit.g_idstack.g_bank[0].u_idstack.g_macro.rdata_hold_s1), stack_bank_en[bank],
                stack_bank_we[bank]);
      end
    endtask

    always @(negedge clk) begin
      int unsigned flops;
      int unsigned loaded;
      if (rst_sync_n) begin
        flops  = 0;
        loaded = 0;
        add_ingest_payload(flops, loaded);
        add_emit_payload(flops, loaded);
        build_bits = flops;
        build_loaded_sum += longint'(loaded);
      end
    end
  end else begin : g_summary

    always @(negedge clk) begin
      int unsigned flops;
      int unsigned loaded;
      if (rst_sync_n) begin
        flops  = 0;
        loaded = 0;
        add(flops, loaded, $bits(u_emit.u_read.g_counter.counter_state) + $bits(
            u_emit.u_read.g_counter.counter_frames) + $bits(u_emit.u_read.g_counter.counter_cluster
            ) + $bits(u_emit.u_read.g_counter.counter_records), 1'b1);
        build_bits = flops;
        build_loaded_sum += longint'(loaded);
      end
    end

  end

  initial begin
    common_bits = 0;
    common_loaded_sum = 0;
    build_bits = 0;
    build_loaded_sum = 0;
    hitbuf_bits = 0;
    hitbuf_loaded_sum = 0;
    cycles = 0;
    fill_accesses = 0;
    fill_hits = 0;
    walk_accesses = 0;
    walk_hits = 0;
  end

  final begin
    string case_path;
    string case_name;
    real fraction;
    real average_bits;
    real fill_ratio;
    real walk_ratio;
    int unsigned total_bits;
    longint unsigned loaded_sum;
    string accesses;
    if (!$value$plusargs("case=%s", case_path)) begin
      case_path = "unnamed";
    end
    case_name = case_path;
    for (int index = case_path.len() - 1; index >= 0; index--) begin
      if (case_path[index] == "/") begin
        case_name = case_path.substr(index + 1, case_path.len() - 1);
        break;
      end
    end
    total_bits = common_bits + build_bits + hitbuf_bits;
    loaded_sum = common_loaded_sum + build_loaded_sum + hitbuf_loaded_sum;
    average_bits = (cycles == 0) ? 0.0 : real'(loaded_sum) / real'(cycles);
    fraction = (total_bits == 0) ? 0.0 : 100.0 * average_bits / real'(total_bits);
    fill_ratio = (fill_hits == 0) ? 0.0 : real'(fill_accesses) / real'(fill_hits);
    walk_ratio = (walk_hits == 0) ? 0.0 : real'(walk_accesses) / real'(walk_hits);
    accesses = $sformatf("cell accesses per hit fill %0.2f walk %0.2f", fill_ratio, walk_ratio);
    $display("power %s: enabled-flop fraction %0.2f%% (%0.0f of %0d flop bits), %s", case_name,
             fraction, average_bits, total_bits, accesses);
  end

endmodule

bind hrl_top hrl_power_checker #(
    .BUILD(BUILD)
) u_power_checker (
    .clk                 (clk),
    .rst_sync_n          (rst_sync_n),
    .ingest_store_row_en (ingest_store_row_en),
    .ingest_ctl_fill_done(ingest_ctl_fill_done),
    .walk_ctl_release    (walk_ctl_release),
    .walk_pend_clear_en  (u_loop.walk_pend_clear_en)
);
