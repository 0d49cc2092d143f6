// Takes the place of hrl_ctl over its netlist (module hrl_ctl_netlist), because Icarus fails on a
// parameter given to a module that has none.
module hrl_ctl
  import hrl_pkg::*;
#(
    parameter build_e BUILD = BUILD_F
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n,

    // ingest
    output logic                                 ctl_ingest_enable,
    output ctrl_cfg_t                            ctl_ingest_cfg,
    output logic                                 ctl_ingest_payload_free,
    output logic          [FRAME_SEGMENTS_W-1:0] ctl_ingest_payload_segments,
    input  logic                                 ingest_ctl_payload_busy,
    input  logic                                 ingest_ctl_frame_in,
    input  logic                                 ingest_ctl_fill_req,
    output logic                                 ctl_ingest_fill_grant,
    input  logic                                 ingest_ctl_fill_done,
    input  fill_summary_t                        ingest_ctl_fill_summary,

    // store and pend
    input  logic                   store_ctl_init_busy,
    output logic                   ctl_store_scrub_start,
    output logic                   ctl_store_scrub_ctx,
    output logic [HIT_COUNT_W-1:0] ctl_store_scrub_hits,
    input  logic                   store_ctl_scrub_done,
    output logic [    NUM_CTX-1:0] ctl_pend_clear_all,
    output logic [    NUM_CTX-1:0] ctl_pend_gate_en,

    // walk and emit
    output logic                               ctl_walk_frame_valid,
    output frame_desc_t                        ctl_walk_frame,
    input  logic                               walk_ctl_frame_take,
    input  logic                               walk_ctl_release,
    input  logic                               walk_ctl_release_ctx,
    input  logic                               walk_ctl_active,
    input  logic                               emit_ctl_frame_done,
    input  logic        [     HIT_COUNT_W-1:0] emit_ctl_frame_hits,
    input  logic        [FRAME_SEGMENTS_W-1:0] emit_ctl_frame_segments,
    input  logic                               emit_ctl_cluster_sent,
    input  logic                               emit_ctl_cluster_collision,

    // apb
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr
);

  hrl_ctl_netlist u_netlist (.*);

endmodule
