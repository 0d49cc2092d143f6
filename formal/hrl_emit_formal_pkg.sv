package hrl_emit_formal_pkg;

  import hrl_pkg::*;
  import hrl_emit_pkg::*;

  // payload words numbered along the ring of segments
  localparam int unsigned LIN_W = SEGMENT_W + SEGMENT_ADDR_W;
  localparam int unsigned PAYLOAD_WORDS = PAYLOAD_SEGMENTS * SEGMENT_WORDS;
  localparam logic [3:0] PAYLOAD_TAG = 4'hA;

  // walk-side state widths
  localparam int unsigned GAP_W = 3;
  localparam int unsigned HELD_FRAMES_W = EMIT_FRAMES_W + 1;
  localparam int unsigned HELD_STACK_W = STACK_RING_ADDR_W + 1;
  localparam int unsigned HELD_RECORDS_W = RECORD_RING_ADDR_W + 1;

  // hit events of the last HISTORY cycles, newest in bit 0
  localparam int unsigned HISTORY = 16;

  // a beat between issue and the port
  typedef struct packed {
    logic [AXIS_OUT_F_W-1:0] data;
    beat_side_t              side;
  } flight_beat_t;

  // the output register, the skid buffer and the issue stage
  localparam int unsigned FLIGHT = AXIS_DEPTH + 1;

  // free choices of the walk side, taken as the rules of the unit interface allow
  typedef struct packed {
    logic                   start;
    frame_desc_t            desc;
    logic                   hit;
    logic                   close_first;
    logic                   second;
    logic                   close;
    logic                   collision;
    logic [HIT_WORDS_W-1:0] words;
    payload_addr_t          payload_start;
    logic                   frame_end;
  } walk_env_t;

  function automatic logic [LIN_W-1:0] ring_sub(input logic [LIN_W-1:0] word,
                                                input logic [LIN_W-1:0] base);
    logic [LIN_W:0] difference;
    difference = {1'b0, word} - {1'b0, base};
    if (word < base) begin
      difference = difference + (LIN_W + 1)'(PAYLOAD_WORDS);
    end
    return difference[LIN_W-1:0];
  endfunction

  // The payload model returns each word's own address, so every output beat names its word.
  function automatic logic [AXIS_IN_W-1:0] payload_word(input logic [LIN_W-1:0] word);
    return {PAYLOAD_TAG, (AXIS_IN_W - 4 - LIN_W)'(0), word};
  endfunction

  // summary of a walked frame, as emit queues it
  function automatic frame_summary_t summary_of(input frame_desc_t desc,
                                                input logic [HIT_COUNT_W-1:0] clusters);
    frame_summary_t summary;
    summary                   = '0;
    summary.payload_segments  = desc.payload_segments;
    summary.hits              = desc.hits;
    summary.clusters          = clusters;
    summary.frame_seq         = desc.frame_seq;
    summary.first_after_reset = desc.first_after_reset;
    summary.dropped           = desc.dropped;
    summary.overflow          = desc.overflow;
    summary.abort             = desc.abort;
    summary.format_error      = desc.format_error;
    summary.tbin_shift        = desc.tbin_shift;
    return summary;
  endfunction

endpackage
