module hrl_ingest_checker
  import hrl_pkg::*;
#(
    parameter build_e BUILD = BUILD_F,
    parameter int unsigned QUEUE_ENTRY_W = 1,
    parameter int unsigned QUEUE_COUNT_W = $clog2(COMMIT_QUEUE_DEPTH + 1)
) (
    // verilator lint_off UNUSEDSIGNAL
    // the properties look at some fields only, and at the payload ports only in build F
    input logic clk,
    input logic rst_n,

    input logic [AXIS_IN_W-1:0] s_axis_tdata,
    input logic                 s_axis_tvalid,
    input logic                 s_axis_tready,
    input logic                 s_axis_tlast,

    input logic          ctl_ingest_enable,
    input logic          ctl_ingest_slot_free,
    input logic          ingest_ctl_frame_start,
    input logic          ingest_ctl_frame_in,
    input logic          ingest_ctl_fill_req,
    input logic          ctl_ingest_fill_grant,
    input logic          ingest_ctl_fill_done,
    input fill_summary_t ingest_ctl_fill_summary,

    input logic                    ingest_store_cell_en,
    input logic                    ingest_store_cell_we,
    input logic                    ingest_store_cell_ctx,
    input logic  [     BANK_W-1:0] ingest_store_cell_bank,
    input logic  [CELL_ADDR_W-1:0] ingest_store_cell_addr,
    input cell_t                   ingest_store_cell_wdata,

    input logic                 ingest_store_row_en,
    input logic                 ingest_store_row_ctx,
    input logic     [HIT_W-1:0] ingest_store_row_addr,
    input hit_row_t             ingest_store_row_wdata,

    input logic                     ingest_hitbuf_ptr_en,
    input logic                     ingest_hitbuf_ptr_ctx,
    input logic         [HIT_W-1:0] ingest_hitbuf_ptr_addr,
    input payload_ptr_t             ingest_hitbuf_ptr_wdata,

    input logic                   ingest_hitbuf_word_en,
    input logic [     SLOT_W-1:0] ingest_hitbuf_word_slot,
    input logic [SLOT_ADDR_W-1:0] ingest_hitbuf_word_addr,

    input logic [NUM_CTX-1:0] ingest_pend_set_en,
    input logic [  HIT_W-1:0] ingest_pend_set_hit,

    input cell_t store_cell_rdata[NUM_CTX][NUM_BANKS],

    input logic                     queue_push,
    input logic                     queue_pop,
    input logic                     queue_head_valid,
    input logic [QUEUE_COUNT_W-1:0] queue_count,
    input logic [QUEUE_ENTRY_W-1:0] queue_push_data,
    input logic [QUEUE_ENTRY_W-1:0] queue_head_data
    // verilator lint_on UNUSEDSIGNAL
);

  localparam bit HasPayload = (BUILD == BUILD_F);
  localparam int unsigned QueueIndexW = $clog2(COMMIT_QUEUE_DEPTH);

  default clocking cb @(posedge clk);
  endclocking

  // verilator lint_off SYNCASYNCNET
  // properties sample the reset in the clock domain, the checker flops reset asynchronously
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  logic input_fire;
  logic first_word;
  logic cell_read;
  logic cell_write;

  assign input_fire = s_axis_tvalid && s_axis_tready;
  assign cell_read  = ingest_store_cell_en && !ingest_store_cell_we;
  assign cell_write = ingest_store_cell_en && ingest_store_cell_we;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_word <= 1'b1;
    end else if (input_fire) begin
      first_word <= s_axis_tlast;
    end
  end

  // input stream
  a_ready_needs_enable :
  assert property (!ctl_ingest_enable |-> !s_axis_tready);

  a_source_holds_word :
  assert property (s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ));

  a_frame_start_pulse :
  assert property (input_fire && first_word |=> ingest_ctl_frame_start);

  a_frame_start_only :
  assert property (!(input_fire && first_word) |=> !ingest_ctl_frame_start);

  a_frame_in_pulse :
  assert property (input_fire && s_axis_tlast |=> ingest_ctl_frame_in);

  a_frame_in_only :
  assert property (!(input_fire && s_axis_tlast) |=> !ingest_ctl_frame_in);

  if (HasPayload) begin : g_slot
    a_first_word_waits_for_slot :
    assert property (first_word && !ctl_ingest_slot_free |-> !s_axis_tready);
  end

  // commit queue
  logic [QUEUE_ENTRY_W-1:0] queue_model[COMMIT_QUEUE_DEPTH];
  logic [QueueIndexW-1:0] model_write_index;
  logic [QueueIndexW-1:0] model_read_index;
  logic [QUEUE_COUNT_W-1:0] model_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_write_index <= '0;
      model_read_index <= '0;
      model_count <= '0;
    end else begin
      if (queue_push) begin
        queue_model[model_write_index] <= queue_push_data;
        model_write_index <= (model_write_index == QueueIndexW'(COMMIT_QUEUE_DEPTH - 1)) ? '0 :
            model_write_index + 1'b1;
      end
      if (queue_pop) begin
        model_read_index <= (model_read_index == QueueIndexW'(COMMIT_QUEUE_DEPTH - 1)) ? '0 :
            model_read_index + 1'b1;
      end
      model_count <= model_count + QUEUE_COUNT_W'(queue_push) - QUEUE_COUNT_W'(queue_pop);
    end
  end

  a_queue_no_push_when_full :
  assert property (queue_push |-> queue_count < QUEUE_COUNT_W'(COMMIT_QUEUE_DEPTH));

  a_queue_no_pop_when_empty :
  assert property (queue_pop |-> queue_head_valid && queue_count != '0);

  a_queue_count :
  assert property (queue_count == model_count);

  a_queue_order :
  assert property (queue_pop |-> queue_head_data == queue_model[model_read_index]);

  // context ownership
  logic owned;
  logic owned_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned <= 1'b0;
      owned_ctx <= 1'b0;
    end else begin
      if (ctl_ingest_fill_grant) begin
        owned <= 1'b1;
      end else if (ingest_ctl_fill_done) begin
        owned <= 1'b0;
      end
      if (ingest_ctl_fill_done) begin
        owned_ctx <= !owned_ctx;
      end
    end
  end

  a_grant_answers_request :
  assert property (ctl_ingest_fill_grant |-> ingest_ctl_fill_req &&
                   (!owned || ingest_ctl_fill_done));

  a_request_held :
  assert property (ingest_ctl_fill_req && !ctl_ingest_fill_grant |=> ingest_ctl_fill_req);

  a_request_after_done :
  assert property (ingest_ctl_fill_req |-> !owned || ingest_ctl_fill_done);

  a_done_while_owned :
  assert property (ingest_ctl_fill_done |-> owned);

  a_cell_while_owned :
  assert property (ingest_store_cell_en |-> owned && ingest_store_cell_ctx == owned_ctx);

  a_row_while_owned :
  assert property (ingest_store_row_en |-> owned && ingest_store_row_ctx == owned_ctx);

  a_pend_while_owned :
  assert property (ingest_pend_set_en != '0 |->
                   owned && ingest_pend_set_en == (NUM_CTX'(1) << owned_ctx));

  // read then write
  a_read_spacing :
  assert property (cell_read |=> !cell_read);

  a_write_follows_read :
  assert property (cell_write |-> $past(
      cell_read
  ) && $stable(
      ingest_store_cell_ctx
  ) && $stable(
      ingest_store_cell_bank
  ) && $stable(
      ingest_store_cell_addr
  ));

  a_read_then_row :
  assert property (cell_read |=> ingest_store_row_en);

  a_row_follows_read :
  assert property (ingest_store_row_en |-> $past(cell_read));

  a_cell_write_data :
  assert property (cell_write |->
                   ingest_store_row_en && ingest_store_cell_wdata.valid &&
                   ingest_store_cell_wdata.hit == ingest_store_row_addr);

  a_collision_flag :
  assert property (ingest_store_row_en |-> ingest_store_row_wdata.collision == !cell_write);

  a_collision_from_read :
  assert property (ingest_store_row_en |-> ingest_store_row_wdata.collision ==
                   store_cell_rdata[$past(
      ingest_store_cell_ctx
  )][$past(
      ingest_store_cell_bank
  )].valid);

  a_cell_address :
  assert property (ingest_store_row_en |-> $past(
      ingest_store_cell_bank
  ) == cell_bank(
      ingest_store_row_wdata.channel, ingest_store_row_wdata.bin
  ) && $past(
      ingest_store_cell_addr
  ) == cell_addr(
      ingest_store_row_wdata.channel, ingest_store_row_wdata.bin
  ));

  a_pend_with_row :
  assert property ((ingest_pend_set_en != '0) == ingest_store_row_en &&
                   (!ingest_store_row_en || ingest_pend_set_hit == ingest_store_row_addr));

  // hit numbering and summary
  logic [HIT_COUNT_W-1:0] frame_rows;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_rows <= '0;
    end else if (ingest_ctl_fill_done) begin
      frame_rows <= '0;
    end else if (ingest_store_row_en) begin
      frame_rows <= frame_rows + 1'b1;
    end
  end

  a_hit_numbers_in_order :
  assert property (ingest_store_row_en |->
                   frame_rows < HIT_COUNT_W'(MAX_HITS) &&
                   ingest_store_row_addr == frame_rows[HIT_W-1:0]);

  a_done_quiet :
  assert property (ingest_ctl_fill_done |-> !ingest_store_row_en && !ingest_store_cell_en);

  a_summary_committed :
  assert property (ingest_ctl_fill_done |-> ingest_ctl_fill_summary.committed == frame_rows);

  a_summary_abort_cause :
  assert property (ingest_ctl_fill_done && ingest_ctl_fill_summary.abort |->
                   ingest_ctl_fill_summary.format_error || ingest_ctl_fill_summary.overflow);

  a_summary_overflow_keeps_all :
  assert property (ingest_ctl_fill_done && ingest_ctl_fill_summary.overflow &&
                   !ingest_ctl_fill_summary.abort |->
                   ingest_ctl_fill_summary.committed == HIT_COUNT_W'(MAX_HITS));

  // payload and pointer writes
  if (HasPayload) begin : g_payload
    logic                   frame_in_delayed;
    logic                   write_boundary;
    logic [     SLOT_W-1:0] expected_slot;
    logic [SLOT_ADDR_W-1:0] last_addr;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frame_in_delayed <= 1'b0;
        write_boundary <= 1'b1;
        expected_slot <= '0;
        last_addr <= '0;
      end else begin
        frame_in_delayed <= ingest_ctl_frame_in;
        if (frame_in_delayed) begin
          write_boundary <= 1'b1;
          expected_slot  <= (expected_slot == SLOT_W'(NUM_SLOTS - 1)) ? '0 : expected_slot + 1'b1;
        end else if (ingest_hitbuf_word_en) begin
          write_boundary <= 1'b0;
        end
        if (ingest_hitbuf_word_en) begin
          last_addr <= ingest_hitbuf_word_addr;
        end
      end
    end

    // a frame writes its slot from word 0 upward and never wraps
    a_payload_contiguous :
    assert property (ingest_hitbuf_word_en |->
                     (write_boundary ? ingest_hitbuf_word_addr == '0 :
                      (ingest_hitbuf_word_addr == last_addr + 1'b1 && last_addr != '1)));

    a_payload_slot :
    assert property (ingest_hitbuf_word_en |-> ingest_hitbuf_word_slot == expected_slot);

    a_pointer_with_row :
    assert property (ingest_hitbuf_ptr_en == ingest_store_row_en &&
                     (!ingest_hitbuf_ptr_en ||
                      (ingest_hitbuf_ptr_ctx == ingest_store_row_ctx &&
                       ingest_hitbuf_ptr_addr == ingest_store_row_addr)));

    a_pointer_length :
    assert property (ingest_hitbuf_ptr_en |->
                     ingest_hitbuf_ptr_wdata.words >= HIT_WORDS_W'(2) &&
                     ingest_hitbuf_ptr_wdata.words <= HIT_WORDS_W'(HIT_WORDS_MAX));
  end else begin : g_no_payload
    a_no_payload_writes :
    assert property (!ingest_hitbuf_word_en && !ingest_hitbuf_ptr_en);
  end

  // coverage
  c_collision :
  cover property (ingest_store_row_en && ingest_store_row_wdata.collision);

  c_queue_full :
  cover property (queue_count == QUEUE_COUNT_W'(COMMIT_QUEUE_DEPTH));

  c_request_waits :
  cover property (ingest_ctl_fill_req && !ctl_ingest_fill_grant ##1 ingest_ctl_fill_req);

  c_input_held_by_queue :
  cover property (ctl_ingest_enable && s_axis_tvalid && !s_axis_tready);

  c_abort :
  cover property (ingest_ctl_fill_done && ingest_ctl_fill_summary.abort);

  c_overflow :
  cover property (ingest_ctl_fill_done && ingest_ctl_fill_summary.overflow);

endmodule

bind hrl_ingest hrl_ingest_checker #(
    .BUILD(BUILD),
    .QUEUE_ENTRY_W(QueueEntryW),
    .QUEUE_COUNT_W(QueueCountW)
) u_checker (.*);
