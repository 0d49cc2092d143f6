package hrl_emit_pkg;

  // frame counts are one bit wider than the frame queue index, so a full queue differs from an
  // empty one
  localparam int unsigned FRAME_TAG_W = hrl_pkg::EMIT_FRAMES_W + 1;

  // id stack ring in four RAMs selected by the top address bits (F)
  localparam int unsigned STACK_BANKS = 4;
  localparam int unsigned STACK_BANK_W = 2;
  localparam int unsigned STACK_BANK_ADDR_W = hrl_pkg::STACK_RING_ADDR_W - STACK_BANK_W;
  localparam int unsigned STACK_BANK_DEPTH = 1 << STACK_BANK_ADDR_W;

  // records written and read are counted with one bit more than the ring address
  localparam int unsigned RECORD_COUNT_W = hrl_pkg::RECORD_RING_ADDR_W + 1;

  // emitter read-ahead and output buffering
  localparam int unsigned ITEM_FIFO_DEPTH = 4;
  localparam int unsigned RECORD_FIFO_DEPTH = 2;
  localparam int unsigned AXIS_DEPTH = 3;

  // cluster accumulation
  localparam int unsigned MOMENT_LO_W = 20;
  localparam int unsigned MOMENT_HI_W = hrl_pkg::MOMENT_W - MOMENT_LO_W;
  localparam int unsigned COORD_W =
      (hrl_pkg::CH_W > hrl_pkg::BIN_W) ? hrl_pkg::CH_W : hrl_pkg::BIN_W;
  localparam int unsigned QUOTIENT_W = COORD_W + hrl_pkg::CENTROID_FRAC_W;
  localparam int unsigned DIVIDEND_W = hrl_pkg::MOMENT_W + hrl_pkg::CENTROID_FRAC_W;
  localparam int unsigned RECORD_W = $bits(hrl_pkg::cluster_record_t);

  // centroid divider issue interval and latency
  localparam int unsigned DIV_ISSUE_CYCLES = 4;
  localparam int unsigned DIV_LATENCY = QUOTIENT_W;

  // id stack entries
  typedef struct packed {
    logic                  last;
    hrl_pkg::payload_ptr_t ptr;
  } stack_hit_t;

  localparam int unsigned STACK_ENTRY_W = $bits(stack_hit_t);

  typedef struct packed {
    logic                                          second_follows;
    logic [STACK_ENTRY_W-hrl_pkg::HIT_COUNT_W-2:0] reserved;
    logic [hrl_pkg::HIT_COUNT_W-1:0]               first_length;
  } stack_header_t;

  typedef union packed {
    stack_hit_t    hit;
    stack_header_t header;
  } stack_entry_t;

  // a frame whose walk has ended, as the emitter needs it
  // the field name abort is kept from the frame record definition
  /* verilator lint_off SYMRSVDWORD */
  typedef struct packed {
    logic [hrl_pkg::FRAME_SEGMENTS_W-1:0] payload_segments;
    logic [hrl_pkg::HIT_COUNT_W-1:0]      hits;
    logic [hrl_pkg::HIT_COUNT_W-1:0]      clusters;
    logic [hrl_pkg::SEQ_W-1:0]            frame_seq;
    logic                                 first_after_reset;
    logic [hrl_pkg::FRAME_COUNT_W-1:0]    dropped;
    logic                                 overflow;
    logic                                 abort;
    logic                                 format_error;
    logic [hrl_pkg::SHIFT_W-1:0]          tbin_shift;
  } frame_summary_t;
  /* verilator lint_on SYMRSVDWORD */

  // record fields of a cluster, waiting beside its centroid division
  typedef struct packed {
    logic                                 collision;
    logic                                 frame_edge;
    logic                                 charge_zero;
    logic [hrl_pkg::CH_W-1:0]             channel_min;
    logic [hrl_pkg::CH_W-1:0]             channel_max;
    logic [hrl_pkg::BIN_W-1:0]            bin_min;
    logic [hrl_pkg::BIN_W-1:0]            bin_max;
    logic [hrl_pkg::HIT_COUNT_W-1:0]      count;
    logic [hrl_pkg::SAMPLE_W-1:0]         peak;
    logic [hrl_pkg::CLUSTER_CHARGE_W-1:0] charge;
  } cluster_side_t;

  // walk-side progress, counted over all frames
  typedef struct packed {
    logic [FRAME_TAG_W-1:0]                frames_started;
    logic [FRAME_TAG_W-1:0]                frames_ended;
    logic [hrl_pkg::STACK_RING_ADDR_W-1:0] stack_end;
    logic [hrl_pkg::STACK_RING_ADDR_W-1:0] headers_written;
    logic [RECORD_COUNT_W-1:0]             records_written;
  } walk_progress_t;

  // sideband of an output beat
  typedef struct packed {
    logic                                 frame_last;
    logic                                 cluster_last;
    logic                                 collision;
    logic [hrl_pkg::HIT_COUNT_W-1:0]      hits;
    logic [hrl_pkg::FRAME_SEGMENTS_W-1:0] payload_segments;
  } beat_side_t;

endpackage
