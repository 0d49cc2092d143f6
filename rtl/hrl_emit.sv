module hrl_emit
  import hrl_pkg::*;
  import hrl_emit_pkg::*;
#(
`ifdef HRL_BUILD_S
    parameter build_e BUILD = BUILD_S,
`else
    parameter build_e BUILD = BUILD_F,
`endif
    parameter int unsigned OUT_W = (BUILD == BUILD_F) ? AXIS_OUT_F_W : AXIS_OUT_S_W
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 walk_emit_frame_start,
    input  frame_desc_t                          walk_emit_frame,
    input  logic                                 walk_emit_hit_valid,
    input  walk_hit_t                            walk_emit_hit,
    input  logic                                 walk_emit_frame_end,
    output logic                                 emit_hitbuf_word_en,
    output payload_addr_t                        emit_hitbuf_word_addr,
    input  logic          [       AXIS_IN_W-1:0] hitbuf_emit_word_rdata,
    output logic          [           OUT_W-1:0] m_axis_tdata,
    output logic                                 m_axis_tvalid,
    input  logic                                 m_axis_tready,
    output logic                                 m_axis_tlast,
    output logic                                 emit_ctl_frame_done,
    output logic          [     HIT_COUNT_W-1:0] emit_ctl_frame_hits,
    output logic          [FRAME_SEGMENTS_W-1:0] emit_ctl_frame_segments,
    output logic                                 emit_ctl_cluster_sent,
    output logic                                 emit_ctl_cluster_collision
);

  // walk side
  // the id stack requests are left open in S
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     stack_idstack_we;
  logic            [ STACK_RING_ADDR_W-1:0] stack_idstack_addr;
  stack_entry_t                             stack_idstack_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     stack_record_we;
  logic            [RECORD_RING_ADDR_W-1:0] stack_record_addr;
  cluster_record_t                          stack_record_wdata;
  logic                                     stack_frames_push;
  frame_summary_t                           stack_frames_item;
  walk_progress_t                           stack_read_progress;

  // frame queue
  logic                                     frames_read_valid;
  frame_summary_t                           frames_read_head;
  logic                                     read_frames_pop;
  // the fill level is read by the checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [       EMIT_FRAMES_W:0] frames_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // emitter
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     read_idstack_req;
  logic            [ STACK_RING_ADDR_W-1:0] read_idstack_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     idstack_read_grant;
  stack_entry_t                             idstack_read_rdata;
  logic                                     read_record_req;
  logic            [RECORD_RING_ADDR_W-1:0] read_record_addr;
  logic                                     record_read_grant;
  cluster_record_t                          record_read_rdata;
  logic                                     record_write;
  logic                                     record_read;
  logic                                     record_access;
  logic                                     read_axis_valid;
  logic            [             OUT_W-1:0] read_axis_data;
  beat_side_t                               read_axis_side;
  logic                                     axis_read_taken;

  hrl_emit_stack #(
      .BUILD(BUILD)
  ) u_stack (
      .clk(clk),
      .rst_n(rst_n),
      .walk_emit_frame_start(walk_emit_frame_start),
      .walk_emit_frame(walk_emit_frame),
      .walk_emit_hit_valid(walk_emit_hit_valid),
      .walk_emit_hit(walk_emit_hit),
      .walk_emit_frame_end(walk_emit_frame_end),
      .stack_idstack_we(stack_idstack_we),
      .stack_idstack_addr(stack_idstack_addr),
      .stack_idstack_wdata(stack_idstack_wdata),
      .stack_record_we(stack_record_we),
      .stack_record_addr(stack_record_addr),
      .stack_record_wdata(stack_record_wdata),
      .stack_frames_push(stack_frames_push),
      .stack_frames_item(stack_frames_item),
      .stack_read_progress(stack_read_progress)
  );

  // frames whose walk has ended wait here for the emitter
  hrl_ram_fifo #(
      .item_t(frame_summary_t),
      .DEPTH(EMIT_FRAMES),
      .NUM_BANKS(1),
      .BYPASS_BEHIND_READ(1'b1)
  ) u_frames (
      .clk(clk),
      .rst_n(rst_n),
      .push(stack_frames_push),
      .push_data(stack_frames_item),
      .pop(read_frames_pop),
      .head_valid(frames_read_valid),
      .head_data(frames_read_head),
      .count(frames_count)
  );

  // The walk writes the ring part that the emitter may be reading, so the write goes first and
  // the emitter repeats its request in the next cycle.
  // Every term of the ring enables and addresses comes from pointer and state flops, with no RAM
  // read data in the same cycle, so each ring gate follows its access and its row bits.
  if (BUILD == BUILD_F) begin : g_idstack
    logic         [STACK_BANK_W-1:0] write_bank;
    logic         [STACK_BANK_W-1:0] read_bank;
    logic         [STACK_BANK_W-1:0] read_bank_s1;
    stack_entry_t                    bank_rdata   [STACK_BANKS];

    assign write_bank = stack_idstack_addr[STACK_RING_ADDR_W-1-:STACK_BANK_W];
    assign read_bank = read_idstack_addr[STACK_RING_ADDR_W-1-:STACK_BANK_W];
    assign idstack_read_grant = !(stack_idstack_we && (write_bank == read_bank));

    for (genvar bank = 0; bank < STACK_BANKS; bank++) begin : g_bank
      logic bank_write;
      logic bank_read;
      logic bank_access;

      assign bank_write = stack_idstack_we && (write_bank == STACK_BANK_W'(bank));
      assign bank_read = read_idstack_req && idstack_read_grant
          && (read_bank == STACK_BANK_W'(bank));
      assign bank_access = bank_write || bank_read;

      hrl_ram_sp #(
          .DEPTH       (STACK_BANK_DEPTH),
          .WIDTH       (STACK_ENTRY_W),
          .GATE_BY_ADDR(1'b1)
      ) u_idstack (
          .clk(clk),
          .rst_n(rst_n),
          .gate_en(bank_access),
          .en(bank_access),
          .we(bank_write),
          .addr (bank_write ? stack_idstack_addr[STACK_BANK_ADDR_W-1:0]
                            : read_idstack_addr[STACK_BANK_ADDR_W-1:0]),
          .wdata(stack_idstack_wdata),
          .rdata(bank_rdata[bank])
      );
    end

    // read data select, which follows the issued reads; it selects data only, so it has no reset
    always_ff @(posedge clk) begin
      if (read_idstack_req && idstack_read_grant) begin
        read_bank_s1 <= read_bank;
      end
    end

    assign idstack_read_rdata = bank_rdata[read_bank_s1];
  end else begin : g_no_idstack
    assign idstack_read_grant = 1'b0;
    assign idstack_read_rdata = '0;
  end

  assign record_read_grant = !stack_record_we;
  assign record_write = stack_record_we;
  assign record_read = read_record_req && record_read_grant;
  assign record_access = record_write || record_read;

  hrl_ram_sp #(
      .DEPTH       (RECORD_RING_DEPTH),
      .WIDTH       (RECORD_W),
      .GATE_BY_ADDR(1'b1)
  ) u_record (
      .clk  (clk),
      .rst_n(rst_n),
      .gate_en(record_access),
      .en   (record_access),
      .we   (record_write),
      .addr (record_write ? stack_record_addr : read_record_addr),
      .wdata(stack_record_wdata),
      .rdata(record_read_rdata)
  );

  hrl_emit_read #(
      .BUILD(BUILD),
      .OUT_W(OUT_W)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .stack_read_progress(stack_read_progress),
      .frames_read_valid(frames_read_valid),
      .frames_read_head(frames_read_head),
      .read_frames_pop(read_frames_pop),
      .read_idstack_req(read_idstack_req),
      .read_idstack_addr(read_idstack_addr),
      .idstack_read_grant(idstack_read_grant),
      .idstack_read_rdata(idstack_read_rdata),
      .read_record_req(read_record_req),
      .read_record_addr(read_record_addr),
      .record_read_grant(record_read_grant),
      .record_read_rdata(record_read_rdata),
      .emit_hitbuf_word_en(emit_hitbuf_word_en),
      .emit_hitbuf_word_addr(emit_hitbuf_word_addr),
      .hitbuf_emit_word_rdata(hitbuf_emit_word_rdata),
      .read_axis_valid(read_axis_valid),
      .read_axis_data(read_axis_data),
      .read_axis_side(read_axis_side),
      .axis_read_taken(axis_read_taken)
  );

  hrl_emit_axis #(
      .OUT_W(OUT_W)
  ) u_axis (
      .clk(clk),
      .rst_n(rst_n),
      .read_axis_valid(read_axis_valid),
      .read_axis_data(read_axis_data),
      .read_axis_side(read_axis_side),
      .axis_read_taken(axis_read_taken),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .emit_ctl_frame_done(emit_ctl_frame_done),
      .emit_ctl_frame_hits(emit_ctl_frame_hits),
      .emit_ctl_frame_segments(emit_ctl_frame_segments),
      .emit_ctl_cluster_sent(emit_ctl_cluster_sent),
      .emit_ctl_cluster_collision(emit_ctl_cluster_collision)
  );

endmodule
