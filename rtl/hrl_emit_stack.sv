module hrl_emit_stack
  import hrl_pkg::*;
  import hrl_emit_pkg::*;
#(
    parameter build_e BUILD = BUILD_F
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     walk_emit_frame_start,
    // the context is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_desc_t                              walk_emit_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     walk_emit_hit_valid,
    // the hit number is not needed here, and S leaves the payload pointer and sides unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  walk_hit_t                                walk_emit_hit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     walk_emit_frame_end,
    output logic                                     stack_idstack_we,
    output logic            [ STACK_RING_ADDR_W-1:0] stack_idstack_addr,
    output stack_entry_t                             stack_idstack_wdata,
    output logic                                     stack_record_we,
    output logic            [RECORD_RING_ADDR_W-1:0] stack_record_addr,
    output cluster_record_t                          stack_record_wdata,
    output logic                                     stack_frames_push,
    output frame_summary_t                           stack_frames_item,
    output walk_progress_t                           stack_read_progress
);

  localparam int unsigned PRODUCT_CHANNEL_W = HIT_CHARGE_W + CH_W;
  localparam int unsigned PRODUCT_BIN_W = HIT_CHARGE_W + BIN_W;
  localparam int unsigned SIDE_FIFO_DEPTH = 4;
  localparam int unsigned SIDE_COUNT_W = $clog2(SIDE_FIFO_DEPTH + 1);
  localparam int unsigned LANES = 2;

  // frame being walked
  logic            [      FRAME_TAG_W-1:0]                 frames_started;
  logic            [      FRAME_TAG_W-1:0]                 frames_ended;
  frame_desc_t                                             walk_desc;
  logic            [      HIT_COUNT_W-1:0]                 walk_clusters;
  frame_summary_t                                          summary_s0;
  logic                                                    summary_push_s1;
  frame_summary_t                                          summary_s1;

  // accumulation
  logic                                                    acc_valid_s1;
  logic                                                    entry_s1;
  logic                                                    end_cluster_s1;
  logic                                                    collision_s1;
  logic            [     HIT_CHARGE_W-1:0]                 charge_s1;
  logic            [         SAMPLE_W-1:0]                 peak_s1;
  logic            [             CH_W-1:0]                 channel_s1;
  logic            [            BIN_W-1:0]                 bin_s1;
  logic            [PRODUCT_CHANNEL_W-1:0]                 product_channel_s1;
  logic            [    PRODUCT_BIN_W-1:0]                 product_bin_s1;

  logic                                                    acc_valid_s2;
  logic                                                    entry_s2;
  logic                                                    end_cluster_s2;
  logic            [        MOMENT_LO_W:0]                 sum_channel_lo_s1;
  logic            [        MOMENT_LO_W:0]                 sum_bin_lo_s1;
  logic                                                    carry_channel_s2;
  logic                                                    carry_bin_s2;
  logic            [      MOMENT_HI_W-1:0]                 product_channel_hi_s2;
  logic            [      MOMENT_HI_W-1:0]                 product_bin_hi_s2;

  logic            [      HIT_COUNT_W-1:0]                 cluster_count;
  logic            [ CLUSTER_CHARGE_W-1:0]                 cluster_charge;
  logic            [         SAMPLE_W-1:0]                 cluster_peak;
  logic            [             CH_W-1:0]                 cluster_channel_min;
  logic            [             CH_W-1:0]                 cluster_channel_max;
  logic            [            BIN_W-1:0]                 cluster_bin_min;
  logic            [            BIN_W-1:0]                 cluster_bin_max;
  logic                                                    cluster_collision;
  logic                                                    cluster_frame_edge;
  logic            [      MOMENT_LO_W-1:0]                 moment_channel_lo;
  logic            [      MOMENT_LO_W-1:0]                 moment_bin_lo;
  logic            [      MOMENT_HI_W-1:0]                 moment_channel_hi;
  logic            [      MOMENT_HI_W-1:0]                 moment_bin_hi;

  logic                                                    finish_s3;
  logic                                                    charge_zero_s3;

  // centroid division
  logic            [            LANES-1:0][DIVIDEND_W-1:0] div_dividend_s3;
  logic            [ CLUSTER_CHARGE_W-1:0]                 div_divisor_s3;
  logic                                                    div_valid;
  logic            [            LANES-1:0][QUOTIENT_W-1:0] div_quotient;
  cluster_side_t                                           side_push_s3;
  cluster_side_t                                           side_head;
  // fifo status is watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                    side_empty;
  logic                                                    side_full;
  logic            [     SIDE_COUNT_W-1:0]                 side_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // record write, the cycle after the divider output
  logic                                                    record_write_s4;
  cluster_record_t                                         record_data_s4;
  cluster_record_t                                         record_next;
  logic            [   RECORD_COUNT_W-1:0]                 records_written;

  // frame order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_started <= '0;
      frames_ended   <= '0;
    end else begin
      if (walk_emit_frame_start) begin
        frames_started <= frames_started + 1'b1;
      end
      if (walk_emit_frame_end) begin
        frames_ended <= frames_ended + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_desc <= '0;
    end else if (walk_emit_frame_start) begin
      walk_desc <= walk_emit_frame;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_clusters <= '0;
    end else if (walk_emit_frame_start) begin
      walk_clusters <= '0;
    end else if (walk_emit_hit_valid && walk_emit_hit.entry) begin
      walk_clusters <= walk_clusters + 1'b1;
    end
  end

  // a frame of zero hits starts and ends in one cycle, so its summary comes from the port
  always_comb begin
    // the context is not part of the summary
    /* verilator lint_off UNUSEDSIGNAL */
    frame_desc_t desc;
    /* verilator lint_on UNUSEDSIGNAL */
    desc                         = walk_emit_frame_start ? walk_emit_frame : walk_desc;
    summary_s0                   = '0;
    summary_s0.payload_segments  = desc.payload_segments;
    summary_s0.hits              = desc.hits;
    summary_s0.clusters          = walk_emit_frame_start ? '0 : walk_clusters;
    summary_s0.frame_seq         = desc.frame_seq;
    summary_s0.first_after_reset = desc.first_after_reset;
    summary_s0.dropped           = desc.dropped;
    summary_s0.overflow          = desc.overflow;
    summary_s0.abort             = desc.abort;
    summary_s0.format_error      = desc.format_error;
    summary_s0.tbin_shift        = desc.tbin_shift;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summary_push_s1 <= 1'b0;
    end else if (walk_emit_frame_end || summary_push_s1) begin
      summary_push_s1 <= walk_emit_frame_end;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_emit_frame_end) begin
      summary_s1 <= summary_s0;
    end
  end

  assign stack_frames_push = summary_push_s1;
  assign stack_frames_item = summary_s1;

  if (BUILD == BUILD_F) begin : g_idstack
    logic                                 hit_write_s1;
    logic         [STACK_RING_ADDR_W-1:0] hit_addr_s1;
    stack_entry_t                         hit_data_s1;
    logic                                 header_write_s1;
    logic         [STACK_RING_ADDR_W-1:0] header_addr_s1;
    stack_entry_t                         header_data_s1;
    logic                                 header_write_s2;
    logic         [STACK_RING_ADDR_W-1:0] header_addr_s2;
    stack_entry_t                         header_data_s2;
    logic         [STACK_RING_ADDR_W-1:0] stack_top;
    logic         [STACK_RING_ADDR_W-1:0] header_addr;
    logic         [      HIT_COUNT_W-1:0] first_length;
    logic         [STACK_RING_ADDR_W-1:0] stack_end;
    logic         [STACK_RING_ADDR_W-1:0] headers_written;
    logic         [STACK_RING_ADDR_W-1:0] hit_addr_s0;
    logic         [STACK_RING_ADDR_W-1:0] header_addr_s0;
    logic         [      HIT_COUNT_W-1:0] first_length_s0;
    stack_entry_t                         hit_data_s0;
    stack_entry_t                         header_data_s0;

    // Frames follow each other in the ring without a gap. The header slot is reserved at the
    // entry and filled once the first side ends, so a cluster holds its header, the first side
    // upward from the entry, then the second side.
    always_comb begin
      hit_addr_s0    = walk_emit_hit.entry ? stack_top + 1'b1 : stack_top;
      header_addr_s0 = walk_emit_hit.entry ? stack_top : header_addr;
      if (walk_emit_hit.entry) begin
        first_length_s0 = HIT_COUNT_W'(1);
      end else if (walk_emit_hit.side == SIDE_FIRST) begin
        first_length_s0 = first_length + 1'b1;
      end else begin
        first_length_s0 = first_length;
      end

      hit_data_s0 = '0;
      hit_data_s0.hit.last = walk_emit_hit.end_cluster && (walk_emit_hit.side == SIDE_SECOND);
      hit_data_s0.hit.ptr = walk_emit_hit.ptr;

      header_data_s0 = '0;
      header_data_s0.header.second_follows = walk_emit_hit.second_follows;
      header_data_s0.header.first_length = first_length_s0;
    end

    // stack pointer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stack_top    <= '0;
        header_addr  <= '0;
        first_length <= '0;
      end else if (walk_emit_hit_valid) begin
        stack_top    <= hit_addr_s0 + 1'b1;
        header_addr  <= header_addr_s0;
        first_length <= first_length_s0;
      end
    end

    // write requests
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hit_write_s1    <= 1'b0;
        header_write_s1 <= 1'b0;
        header_write_s2 <= 1'b0;
      end else begin
        hit_write_s1    <= walk_emit_hit_valid;
        header_write_s1 <= walk_emit_hit_valid && walk_emit_hit.end_first;
        header_write_s2 <= header_write_s1;
      end
    end

    always_ff @(posedge clk) begin
      if (walk_emit_hit_valid) begin
        hit_addr_s1 <= hit_addr_s0;
        hit_data_s1 <= hit_data_s0;
      end
      if (walk_emit_hit_valid && walk_emit_hit.end_first) begin
        header_addr_s1 <= header_addr_s0;
        header_data_s1 <= header_data_s0;
      end
      if (header_write_s1) begin
        header_addr_s2 <= header_addr_s1;
        header_data_s2 <= header_data_s1;
      end
    end

    // id stack progress
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stack_end       <= '0;
        headers_written <= '0;
      end else begin
        if (hit_write_s1) begin
          stack_end <= hit_addr_s1 + 1'b1;
        end
        if (header_write_s2) begin
          headers_written <= headers_written + 1'b1;
        end
      end
    end

    // a hit event is at least five cycles after the previous one, so the header write of one
    // event never meets the hit write of the next
    assign stack_idstack_we                    = hit_write_s1 || header_write_s2;
    assign stack_idstack_addr                  = hit_write_s1 ? hit_addr_s1 : header_addr_s2;
    assign stack_idstack_wdata                 = hit_write_s1 ? hit_data_s1 : header_data_s2;

    assign stack_read_progress.stack_end       = stack_end;
    assign stack_read_progress.headers_written = headers_written;
  end else begin : g_no_idstack
    assign stack_idstack_we                    = 1'b0;
    assign stack_idstack_addr                  = '0;
    assign stack_idstack_wdata                 = '0;
    assign stack_read_progress.stack_end       = '0;
    assign stack_read_progress.headers_written = '0;
  end

  // hit products
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_s1 <= 1'b0;
      acc_valid_s2 <= 1'b0;
      finish_s3    <= 1'b0;
    end else begin
      acc_valid_s1 <= walk_emit_hit_valid;
      acc_valid_s2 <= acc_valid_s1;
      finish_s3    <= acc_valid_s2 && end_cluster_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_emit_hit_valid) begin
      entry_s1           <= walk_emit_hit.entry;
      end_cluster_s1     <= walk_emit_hit.end_cluster;
      collision_s1       <= walk_emit_hit.collision;
      charge_s1          <= walk_emit_hit.charge;
      peak_s1            <= walk_emit_hit.peak;
      channel_s1         <= walk_emit_hit.channel;
      bin_s1             <= walk_emit_hit.bin;
      product_channel_s1 <= walk_emit_hit.charge * walk_emit_hit.channel;
      product_bin_s1     <= walk_emit_hit.charge * walk_emit_hit.bin;
    end
  end

  // cluster sums, low half of the moments
  always_comb begin
    sum_channel_lo_s1 = {1'b0, entry_s1 ? '0 : moment_channel_lo}
                      + {1'b0, product_channel_s1[MOMENT_LO_W-1:0]};
    sum_bin_lo_s1 = {1'b0, entry_s1 ? '0 : moment_bin_lo} + {1'b0, product_bin_s1[MOMENT_LO_W-1:0]};
  end

  // Every accumulator is loaded from its cluster's entry hit alone, but synthesis can fold the entry
  // select into an adder or compare that still reads the old value, and a gate-level run from X
  // then keeps that X for good. The accumulators are reset to avoid it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cluster_count       <= '0;
      cluster_charge      <= '0;
      cluster_peak        <= '0;
      cluster_channel_min <= '0;
      cluster_channel_max <= '0;
      cluster_bin_min     <= '0;
      cluster_bin_max     <= '0;
      cluster_collision   <= 1'b0;
      cluster_frame_edge  <= 1'b0;
      moment_channel_lo   <= '0;
      moment_bin_lo       <= '0;
    end else if (acc_valid_s1) begin
      cluster_count  <= entry_s1 ? HIT_COUNT_W'(1) : cluster_count + 1'b1;
      cluster_charge <= (entry_s1 ? '0 : cluster_charge) + CLUSTER_CHARGE_W'(charge_s1);
      if (entry_s1 || peak_s1 > cluster_peak) begin
        cluster_peak <= peak_s1;
      end
      if (entry_s1 || channel_s1 < cluster_channel_min) begin
        cluster_channel_min <= channel_s1;
      end
      if (entry_s1 || channel_s1 > cluster_channel_max) begin
        cluster_channel_max <= channel_s1;
      end
      if (entry_s1 || bin_s1 < cluster_bin_min) begin
        cluster_bin_min <= bin_s1;
      end
      if (entry_s1 || bin_s1 > cluster_bin_max) begin
        cluster_bin_max <= bin_s1;
      end
      cluster_collision <= entry_s1 ? collision_s1 : (cluster_collision || collision_s1);
      cluster_frame_edge <= (!entry_s1 && cluster_frame_edge) || (bin_s1 == '0) || (bin_s1 == '1);
      moment_channel_lo <= sum_channel_lo_s1[MOMENT_LO_W-1:0];
      moment_bin_lo <= sum_bin_lo_s1[MOMENT_LO_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid_s1) begin
      entry_s2 <= entry_s1;
      end_cluster_s2 <= end_cluster_s1;
      carry_channel_s2 <= sum_channel_lo_s1[MOMENT_LO_W];
      carry_bin_s2 <= sum_bin_lo_s1[MOMENT_LO_W];
      product_channel_hi_s2 <= MOMENT_HI_W'(product_channel_s1 >> MOMENT_LO_W);
      product_bin_hi_s2 <= MOMENT_HI_W'(product_bin_s1 >> MOMENT_LO_W);
    end
  end

  // cluster sums, high half of the moments
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moment_channel_hi <= '0;
      moment_bin_hi     <= '0;
    end else if (acc_valid_s2) begin
      moment_channel_hi <= (entry_s2 ? '0 : moment_channel_hi) + product_channel_hi_s2
                         + MOMENT_HI_W'(carry_channel_s2);
      moment_bin_hi <= (entry_s2 ? '0 : moment_bin_hi) + product_bin_hi_s2
                     + MOMENT_HI_W'(carry_bin_s2);
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid_s2 && end_cluster_s2) begin
      charge_zero_s3 <= (cluster_charge == '0);
    end
  end

  // centroid division
  always_comb begin
    if (charge_zero_s3) begin
      div_dividend_s3 = '0;
      div_divisor_s3  = CLUSTER_CHARGE_W'(1);
    end else begin
      div_dividend_s3[0] = {moment_channel_hi, moment_channel_lo, CENTROID_FRAC_W'(0)};
      div_dividend_s3[1] = {moment_bin_hi, moment_bin_lo, CENTROID_FRAC_W'(0)};
      div_divisor_s3 = cluster_charge;
    end

    side_push_s3             = '0;
    side_push_s3.collision   = cluster_collision;
    side_push_s3.frame_edge  = cluster_frame_edge;
    side_push_s3.charge_zero = charge_zero_s3;
    side_push_s3.channel_min = cluster_channel_min;
    side_push_s3.channel_max = cluster_channel_max;
    side_push_s3.bin_min     = cluster_bin_min;
    side_push_s3.bin_max     = cluster_bin_max;
    side_push_s3.count       = cluster_count;
    side_push_s3.peak        = cluster_peak;
    side_push_s3.charge      = cluster_charge;
  end

  hrl_emit_div #(
      .LANES(LANES),
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W(CLUSTER_CHARGE_W),
      .QUOTIENT_W(QUOTIENT_W)
  ) u_div (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(finish_s3),
      .in_dividend(div_dividend_s3),
      .in_divisor(div_divisor_s3),
      .out_valid(div_valid),
      .out_quotient(div_quotient)
  );

  // record fields wait here while their centroids are divided
  if (SIDE_FIFO_DEPTH * DIV_ISSUE_CYCLES < DIV_LATENCY) begin : g_side_depth_check
    $error("side fifo shallower than the divisions in flight");
  end

  hrl_emit_fifo #(
      .item_t(cluster_side_t),
      .DEPTH (SIDE_FIFO_DEPTH)
  ) u_side_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(finish_s3),
      .push_item(side_push_s3),
      .pop(div_valid),
      .head(side_head),
      .empty(side_empty),
      .full(side_full),
      .count(side_count)
  );

  // record assembly
  // a cluster without charge is placed at 32 (min + max), the midpoint in 1/64 units
  localparam int unsigned MIDPOINT_SHIFT = CENTROID_FRAC_W - 1;

  always_comb begin
    record_next                            = '0;
    record_next.word_type                  = WT_CLUSTER;
    record_next.collision                  = side_head.collision;
    record_next.frame_edge                 = side_head.frame_edge;
    record_next.channel_min[CH_W-1:0]      = side_head.channel_min;
    record_next.channel_max[CH_W-1:0]      = side_head.channel_max;
    record_next.bin_min[BIN_W-1:0]         = side_head.bin_min;
    record_next.bin_max[BIN_W-1:0]         = side_head.bin_max;
    record_next.hit_count[HIT_COUNT_W-1:0] = side_head.count;
    record_next.peak                       = side_head.peak;
    record_next.charge                     = side_head.charge;
    if (side_head.charge_zero) begin
      record_next.channel_centroid = CENTROID_W'(
          (CH_W + 1)'(side_head.channel_min) + (CH_W + 1)'(side_head.channel_max)) << MIDPOINT_SHIFT;
      record_next.bin_centroid = CENTROID_W'(
          (BIN_W + 1)'(side_head.bin_min) + (BIN_W + 1)'(side_head.bin_max)) << MIDPOINT_SHIFT;
    end else begin
      record_next.channel_centroid = CENTROID_W'(div_quotient[0]);
      record_next.bin_centroid     = CENTROID_W'(div_quotient[1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_write_s4 <= 1'b0;
    end else begin
      record_write_s4 <= div_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (div_valid) begin
      record_data_s4 <= record_next;
    end
  end

  // records of consecutive frames follow each other in the ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_written <= '0;
    end else if (record_write_s4) begin
      records_written <= records_written + 1'b1;
    end
  end

  assign stack_record_we    = record_write_s4;
  assign stack_record_addr  = records_written[RECORD_RING_ADDR_W-1:0];
  assign stack_record_wdata = record_data_s4;

  // progress towards the emitter
  assign stack_read_progress.frames_started  = frames_started;
  assign stack_read_progress.frames_ended    = frames_ended;
  assign stack_read_progress.records_written = records_written;

endmodule
