module hrl_emit
  import hrl_pkg::*;
  import hrl_emit_pkg::*;
#(
    parameter build_e BUILD = BUILD_F,
    parameter int unsigned OUT_W = (BUILD == BUILD_F) ? AXIS_OUT_F_W : AXIS_OUT_S_W
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          walk_emit_frame_start,
    input  frame_desc_t                   walk_emit_frame,
    input  logic                          walk_emit_hit_valid,
    input  walk_hit_t                     walk_emit_hit,
    input  logic                          walk_emit_frame_end,
    output logic                          emit_hitbuf_word_en,
    output logic        [     SLOT_W-1:0] emit_hitbuf_word_slot,
    output logic        [SLOT_ADDR_W-1:0] emit_hitbuf_word_addr,
    input  logic        [  AXIS_IN_W-1:0] hitbuf_emit_word_rdata,
    output logic        [      OUT_W-1:0] m_axis_tdata,
    output logic                          m_axis_tvalid,
    input  logic                          m_axis_tready,
    output logic                          m_axis_tlast,
    output logic                          emit_ctl_frame_done,
    output logic                          emit_ctl_frame_ebuf,
    output logic        [     SLOT_W-1:0] emit_ctl_frame_slot,
    output logic                          emit_ctl_cluster_sent,
    output logic                          emit_ctl_cluster_collision
);

  // walk side
  // the id stack requests are left open in S
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               stack_idstack_we;
  logic                               stack_idstack_ebuf;
  logic            [STACK_ADDR_W-1:0] stack_idstack_addr;
  stack_entry_t                       stack_idstack_wdata;
  logic                               stack_record_we;
  logic                               stack_record_ebuf;
  logic            [       HIT_W-1:0] stack_record_addr;
  cluster_record_t                    stack_record_wdata;
  logic            [ FRAME_TAG_W-1:0] stack_read_frames;
  ebuf_status_t    [    NUM_EBUF-1:0] stack_read_status;

  // emitter
  logic                               read_idstack_req;
  logic                               read_idstack_ebuf;
  logic            [STACK_ADDR_W-1:0] read_idstack_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               idstack_read_grant;
  stack_entry_t    [    NUM_EBUF-1:0] idstack_read_rdata;
  logic                               read_record_req;
  logic                               read_record_ebuf;
  logic            [       HIT_W-1:0] read_record_addr;
  logic                               record_read_grant;
  cluster_record_t [    NUM_EBUF-1:0] record_read_rdata;
  logic                               read_axis_valid;
  logic            [       OUT_W-1:0] read_axis_data;
  beat_side_t                         read_axis_side;
  logic                               axis_read_taken;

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
      .stack_idstack_ebuf(stack_idstack_ebuf),
      .stack_idstack_addr(stack_idstack_addr),
      .stack_idstack_wdata(stack_idstack_wdata),
      .stack_record_we(stack_record_we),
      .stack_record_ebuf(stack_record_ebuf),
      .stack_record_addr(stack_record_addr),
      .stack_record_wdata(stack_record_wdata),
      .stack_read_frames(stack_read_frames),
      .stack_read_status(stack_read_status)
  );

  // the walk writes the buffer that the emitter may be reading, so the write goes first and
  // the emitter repeats its request in the next cycle
  assign idstack_read_grant = !(stack_idstack_we && (stack_idstack_ebuf == read_idstack_ebuf));
  assign record_read_grant  = !(stack_record_we && (stack_record_ebuf == read_record_ebuf));

  for (genvar ebuf = 0; ebuf < NUM_EBUF; ebuf++) begin : g_ebuf
    logic record_write;
    logic record_read;

    if (BUILD == BUILD_F) begin : g_idstack
      logic idstack_write;
      logic idstack_read;

      assign idstack_write = stack_idstack_we && (stack_idstack_ebuf == 1'(ebuf));
      assign idstack_read  = read_idstack_req && idstack_read_grant
                           && (read_idstack_ebuf == 1'(ebuf));

      hrl_ram_sp #(
          .DEPTH(STACK_DEPTH),
          .WIDTH(STACK_ENTRY_W)
      ) u_idstack (
          .clk(clk),
          .en(idstack_write || idstack_read),
          .we(idstack_write),
          .addr(idstack_write ? stack_idstack_addr : read_idstack_addr),
          .wdata(stack_idstack_wdata),
          .rdata(idstack_read_rdata[ebuf])
      );
    end else begin : g_no_idstack
      assign idstack_read_rdata[ebuf] = '0;
    end

    assign record_write = stack_record_we && (stack_record_ebuf == 1'(ebuf));
    assign record_read  = read_record_req && record_read_grant && (read_record_ebuf == 1'(ebuf));

    hrl_ram_sp #(
        .DEPTH(MAX_HITS),
        .WIDTH(RECORD_W)
    ) u_record (
        .clk(clk),
        .en(record_write || record_read),
        .we(record_write),
        .addr(record_write ? stack_record_addr : read_record_addr),
        .wdata(stack_record_wdata),
        .rdata(record_read_rdata[ebuf])
    );
  end

  hrl_emit_read #(
      .BUILD(BUILD),
      .OUT_W(OUT_W)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .stack_read_frames(stack_read_frames),
      .stack_read_status(stack_read_status),
      .read_idstack_req(read_idstack_req),
      .read_idstack_ebuf(read_idstack_ebuf),
      .read_idstack_addr(read_idstack_addr),
      .idstack_read_grant(idstack_read_grant),
      .idstack_read_rdata(idstack_read_rdata),
      .read_record_req(read_record_req),
      .read_record_ebuf(read_record_ebuf),
      .read_record_addr(read_record_addr),
      .record_read_grant(record_read_grant),
      .record_read_rdata(record_read_rdata),
      .emit_hitbuf_word_en(emit_hitbuf_word_en),
      .emit_hitbuf_word_slot(emit_hitbuf_word_slot),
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
      .emit_ctl_frame_ebuf(emit_ctl_frame_ebuf),
      .emit_ctl_frame_slot(emit_ctl_frame_slot),
      .emit_ctl_cluster_sent(emit_ctl_cluster_sent),
      .emit_ctl_cluster_collision(emit_ctl_cluster_collision)
  );

endmodule
