// Takes the place of hrl_ingest over its netlist (module hrl_ingest_netlist). Icarus fails on a
// parameter given to a module that has none, and it connects no unpacked array to the flat port
// that synthesis makes of store_cell_rdata, with element [0][0] in the top bits.
module hrl_ingest
  import hrl_pkg::*;
#(
    parameter build_e BUILD = BUILD_F
) (
    input logic clk,
    input logic rst_n,

    input  logic [AXIS_IN_W-1:0] s_axis_tdata,
    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic                 s_axis_tlast,

    input  logic                                 ctl_ingest_enable,
    input  ctrl_cfg_t                            ctl_ingest_cfg,
    input  logic                                 ctl_ingest_payload_free,
    input  logic          [FRAME_SEGMENTS_W-1:0] ctl_ingest_payload_segments,
    output logic                                 ingest_ctl_payload_busy,
    output logic                                 ingest_ctl_frame_in,
    output logic                                 ingest_ctl_fill_req,
    input  logic                                 ctl_ingest_fill_grant,
    output logic                                 ingest_ctl_fill_done,
    output fill_summary_t                        ingest_ctl_fill_summary,

    output logic                    ingest_store_cell_en,
    output logic                    ingest_store_cell_we,
    output logic                    ingest_store_cell_ctx,
    output logic  [     BANK_W-1:0] ingest_store_cell_bank,
    output logic  [CELL_ADDR_W-1:0] ingest_store_cell_addr,
    output cell_t                   ingest_store_cell_wdata,

    output bank_gate_t ingest_store_bank_gate,

    output logic                 ingest_store_row_en,
    output logic                 ingest_store_row_ctx,
    output logic     [HIT_W-1:0] ingest_store_row_addr,
    output hit_row_t             ingest_store_row_wdata,

    output logic                     ingest_hitbuf_ptr_en,
    output logic                     ingest_hitbuf_ptr_ctx,
    output logic         [HIT_W-1:0] ingest_hitbuf_ptr_addr,
    output payload_ptr_t             ingest_hitbuf_ptr_wdata,

    output logic                          ingest_hitbuf_word_en,
    output payload_addr_t                 ingest_hitbuf_word_addr,
    output logic          [AXIS_IN_W-1:0] ingest_hitbuf_word_wdata,

    output logic [NUM_CTX-1:0] ingest_pend_set_en,
    output logic [  HIT_W-1:0] ingest_pend_set_hit,

    input cell_t store_cell_rdata[NUM_CTX][NUM_BANKS]
);

  localparam int unsigned CELLS = NUM_CTX * NUM_BANKS;
  localparam int unsigned CELL_W = $bits(cell_t);

  logic [CELLS*CELL_W-1:0] store_cell_rdata_flat;

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      assign store_cell_rdata_flat[(CELLS-1-(ctx*NUM_BANKS+bank))*CELL_W+:CELL_W] =
          store_cell_rdata[ctx][bank];
    end
  end

  hrl_ingest_netlist u_netlist (
      .*,
      .store_cell_rdata(store_cell_rdata_flat)
  );

endmodule
