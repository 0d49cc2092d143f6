// Takes the place of hrl_emit over its netlist (module hrl_emit_netlist), because Icarus fails on
// a parameter given to a module that has none.
module hrl_emit
  import hrl_pkg::*;
#(
    parameter build_e BUILD = BUILD_F,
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

  hrl_emit_netlist u_netlist (.*);

endmodule
