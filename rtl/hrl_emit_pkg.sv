package hrl_emit_pkg;

  // frames started and finished are counted modulo four, which covers the two buffers in flight
  localparam int unsigned FRAME_TAG_W = 2;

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

  // walk-side progress of one emission buffer
  typedef struct packed {
    hrl_pkg::frame_desc_t            desc;
    logic                            walk_done;
    logic [hrl_pkg::HIT_COUNT_W-1:0] clusters;
    logic [hrl_pkg::HIT_COUNT_W-1:0] headers_done;
    logic [hrl_pkg::HIT_COUNT_W-1:0] records_done;
    logic [hrl_pkg::STACK_ADDR_W:0]  entries_written;
  } ebuf_status_t;

  // sideband of an output beat
  typedef struct packed {
    logic                       frame_last;
    logic                       cluster_last;
    logic                       collision;
    logic                       ebuf;
    logic [hrl_pkg::SLOT_W-1:0] slot;
  } beat_side_t;

endpackage
