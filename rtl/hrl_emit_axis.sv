module hrl_emit_axis
  import hrl_pkg::*;
  import hrl_emit_pkg::*;
#(
    parameter int unsigned OUT_W = AXIS_OUT_F_W
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              read_axis_valid,
    input  logic       [           OUT_W-1:0] read_axis_data,
    input  beat_side_t                        read_axis_side,
    output logic                              axis_read_taken,
    output logic       [           OUT_W-1:0] m_axis_tdata,
    output logic                              m_axis_tvalid,
    input  logic                              m_axis_tready,
    output logic                              m_axis_tlast,
    output logic                              emit_ctl_frame_done,
    output logic       [     HIT_COUNT_W-1:0] emit_ctl_frame_hits,
    output logic       [FRAME_SEGMENTS_W-1:0] emit_ctl_frame_segments,
    output logic                              emit_ctl_cluster_sent,
    output logic                              emit_ctl_cluster_collision
);

  localparam int unsigned SKID_DEPTH = AXIS_DEPTH - 1;

  typedef struct packed {
    logic [OUT_W-1:0] data;
    beat_side_t       side;
  } beat_t;

  beat_t                              beat_in;
  beat_t                              out_beat;
  logic                               out_valid;
  logic                               out_last;
  logic                               taken;
  logic                               out_load;
  logic                               skid_push;
  logic                               skid_pop;
  beat_t                              skid_head;
  logic                               skid_empty;
  // watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               skid_full;
  logic  [$clog2(SKID_DEPTH + 1)-1:0] skid_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beat_in.data = read_axis_data;
  assign beat_in.side = read_axis_side;

  assign taken        = out_valid && m_axis_tready;
  assign out_load     = !out_valid || taken;
  assign skid_pop     = out_load && !skid_empty;
  assign skid_push    = read_axis_valid && !(out_load && skid_empty);

  // beats that find the output register busy wait here in order
  hrl_emit_fifo #(
      .item_t(beat_t),
      .DEPTH (SKID_DEPTH)
  ) u_skid_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(skid_push),
      .push_item(beat_in),
      .pop(skid_pop),
      .head(skid_head),
      .empty(skid_empty),
      .full(skid_full),
      .count(skid_count)
  );

  // output register
  // valid and last are reset so that the port is known from reset on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_last  <= 1'b0;
    end else if (out_load) begin
      out_valid <= !skid_empty || read_axis_valid;
      if (!skid_empty) begin
        out_last <= skid_head.side.frame_last;
      end else begin
        out_last <= read_axis_valid && read_axis_side.frame_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && !skid_empty) begin
      out_beat <= skid_head;
    end else if (out_load && read_axis_valid) begin
      out_beat <= beat_in;
    end
  end

  assign m_axis_tdata    = out_beat.data;
  assign m_axis_tvalid   = out_valid;
  assign m_axis_tlast    = out_last;
  assign axis_read_taken = taken;

  // completion pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_ctl_frame_done   <= 1'b0;
      emit_ctl_cluster_sent <= 1'b0;
    end else begin
      emit_ctl_frame_done   <= taken && out_beat.side.frame_last;
      emit_ctl_cluster_sent <= taken && out_beat.side.cluster_last;
    end
  end

  always_ff @(posedge clk) begin
    if (taken && out_beat.side.frame_last) begin
      emit_ctl_frame_hits     <= out_beat.side.hits;
      emit_ctl_frame_segments <= out_beat.side.payload_segments;
    end
    if (taken && out_beat.side.cluster_last) begin
      emit_ctl_cluster_collision <= out_beat.side.collision;
    end
  end

endmodule
