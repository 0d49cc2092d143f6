module hrl_ctl_regs
  import hrl_pkg::*;
#(
    parameter build_e BUILD = BUILD_F,
    parameter int unsigned DRAIN_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_ready,

    // apb
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    // verilator lint_off UNUSEDSIGNAL
    // paddr bits 1:0 and pprot are ignored by the register map
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [           2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // configuration
    output ctrl_cfg_t regs_ingest_cfg,

    // status
    input logic               status_init_busy,
    input logic [NUM_CTX-1:0] status_ctx_busy,
    input logic               status_emit_busy,
    input logic               status_payload_busy,
    input logic               status_walk_active,
    input logic               status_scrub_active,

    // counter events
    input logic                     ingest_regs_frame_in,
    input logic                     ingest_regs_fill_done,
    input logic [  HIT_COUNT_W-1:0] ingest_regs_fill_accepted,
    input logic [FRAME_COUNT_W-1:0] ingest_regs_fill_dropped,
    input logic                     ingest_regs_fill_overflow,
    input logic                     ingest_regs_fill_abort,
    input logic                     emit_regs_frame_done,
    input logic                     emit_regs_cluster_sent,
    input logic                     emit_regs_cluster_collision,
    input logic                     walk_regs_drain_valid,
    input logic [      DRAIN_W-1:0] walk_regs_drain_cycles
);

  localparam int unsigned DATA_W = 32;
  localparam int unsigned ADD_W = FRAME_COUNT_W;
  localparam int unsigned CTRL_OVF_BIT = 8;
  localparam logic [7:0] ID_BUILD = (BUILD == BUILD_F) ? ID_BUILD_F : ID_BUILD_S;
  localparam logic [DATA_W-1:0] ID_WORD = ID_VALUE | DATA_W'(ID_BUILD);

  typedef enum int unsigned {
    CNT_FRAMES_IN,
    CNT_FRAMES_OUT,
    CNT_HITS_ACCEPTED,
    CNT_HITS_DROPPED,
    CNT_COLLISIONS,
    CNT_CLUSTERS,
    CNT_OVERFLOWS,
    CNT_ABORTS,
    NUM_COUNTERS
  } counter_e;

  typedef struct packed {
    logic [DATA_W-11:0] reserved;
    logic               scrub_active;
    logic               walk_active;
    logic [1:0]         reserved_b;
    logic               payload_busy;
    logic               reserved_a;
    logic               emit_busy;
    logic [1:0]         ctx_busy;
    logic               init_busy;
  } status_word_t;

  logic access_s0;
  logic write_s0;
  logic mapped_s0;
  logic [APB_ADDR_W-1:0] word_addr_s0;
  logic [DATA_W-1:0] read_data_s0;
  status_word_t status_s0;

  ctrl_cfg_t ctrl_s1;
  logic [DATA_W-1:0] count_s1[NUM_COUNTERS];
  logic [NUM_COUNTERS-1:0] count_en_s0;
  logic [ADD_W-1:0] count_add_s0[NUM_COUNTERS];
  logic [DRAIN_W-1:0] drain_last_s1;
  logic [DRAIN_W-1:0] drain_max_s1;
  logic [DRAIN_W-1:0] drain_max_kept_s0;
  logic drain_max_write_s0;
  logic drain_max_en_s0;

  // rst_sync_ready is a flop copy of the synchronized reset, so an access completes in the first
  // cycle out of reset while the reset net stays on reset pins
  assign pready = rst_sync_ready;
  assign access_s0 = psel && penable && rst_sync_ready;
  assign write_s0 = access_s0 && pwrite;
  assign word_addr_s0 = {paddr[APB_ADDR_W-1:2], 2'b00};

  always_comb begin
    status_s0 = '0;
    status_s0.init_busy = status_init_busy;
    status_s0.ctx_busy = status_ctx_busy;
    status_s0.emit_busy = status_emit_busy;
    status_s0.payload_busy = (BUILD == BUILD_F) && status_payload_busy;
    status_s0.walk_active = status_walk_active;
    status_s0.scrub_active = status_scrub_active;
  end

  always_comb begin
    mapped_s0 = 1'b1;
    read_data_s0 = '0;
    unique case (word_addr_s0)
      REG_ID: read_data_s0 = ID_WORD;
      REG_VERSION: read_data_s0 = VERSION_VALUE;
      REG_CTRL: begin
        read_data_s0[SHIFT_W-1:0]  = ctrl_s1.tbin_shift;
        read_data_s0[CTRL_OVF_BIT] = ctrl_s1.ovf_drop;
      end
      REG_STATUS: read_data_s0 = status_s0;
      REG_FRAMES_IN: read_data_s0 = count_s1[CNT_FRAMES_IN];
      REG_FRAMES_OUT: read_data_s0 = count_s1[CNT_FRAMES_OUT];
      REG_HITS_ACCEPTED: read_data_s0 = count_s1[CNT_HITS_ACCEPTED];
      REG_HITS_DROPPED: read_data_s0 = count_s1[CNT_HITS_DROPPED];
      REG_COLLISIONS: read_data_s0 = count_s1[CNT_COLLISIONS];
      REG_CLUSTERS: read_data_s0 = count_s1[CNT_CLUSTERS];
      REG_OVERFLOWS: read_data_s0 = count_s1[CNT_OVERFLOWS];
      REG_ABORTS: read_data_s0 = count_s1[CNT_ABORTS];
      REG_DRAIN_LAST: read_data_s0 = DATA_W'(drain_last_s1);
      REG_DRAIN_MAX: read_data_s0 = DATA_W'(drain_max_s1);
      default: mapped_s0 = 1'b0;
    endcase
  end

  // read data and the error are decoded in the access phase, so a read returns the register as it
  // is in the cycle that completes the transfer
  assign prdata  = (access_s0 && mapped_s0 && !pwrite) ? read_data_s0 : '0;
  assign pslverr = access_s0 && !mapped_s0;

  // control register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_s1.tbin_shift <= '0;
    end else if (write_s0 && (word_addr_s0 == REG_CTRL) && pstrb[0]) begin
      ctrl_s1.tbin_shift <= pwdata[SHIFT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_s1.ovf_drop <= 1'b0;
    end else if (write_s0 && (word_addr_s0 == REG_CTRL) && pstrb[CTRL_OVF_BIT/8]) begin
      ctrl_s1.ovf_drop <= pwdata[CTRL_OVF_BIT];
    end
  end

  assign regs_ingest_cfg = ctrl_s1;

  // event counters
  always_comb begin
    count_en_s0 = '0;
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      count_add_s0[c] = ADD_W'(1);
    end

    count_en_s0[CNT_FRAMES_IN] = ingest_regs_frame_in;
    count_en_s0[CNT_FRAMES_OUT] = emit_regs_frame_done;
    count_en_s0[CNT_HITS_ACCEPTED] = ingest_regs_fill_done && (ingest_regs_fill_accepted != '0);
    count_add_s0[CNT_HITS_ACCEPTED] = ADD_W'(ingest_regs_fill_accepted);
    count_en_s0[CNT_HITS_DROPPED] = ingest_regs_fill_done && (ingest_regs_fill_dropped != '0);
    count_add_s0[CNT_HITS_DROPPED] = ingest_regs_fill_dropped;
    count_en_s0[CNT_COLLISIONS] = emit_regs_cluster_sent && emit_regs_cluster_collision;
    count_en_s0[CNT_CLUSTERS] = emit_regs_cluster_sent;
    count_en_s0[CNT_OVERFLOWS] = ingest_regs_fill_done && ingest_regs_fill_overflow;
    count_en_s0[CNT_ABORTS] = ingest_regs_fill_done && ingest_regs_fill_abort;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        count_s1[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        if (count_en_s0[c]) begin
          count_s1[c] <= count_s1[c] + DATA_W'(count_add_s0[c]);
        end
      end
    end
  end

  // drain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_last_s1 <= '0;
    end else if (walk_regs_drain_valid) begin
      drain_last_s1 <= walk_regs_drain_cycles;
    end
  end

  // any write clears the register whatever pstrb, and a drain ending in the same cycle is kept
  assign drain_max_write_s0 = write_s0 && (word_addr_s0 == REG_DRAIN_MAX);
  assign drain_max_kept_s0 = drain_max_write_s0 ? '0 : drain_max_s1;
  assign drain_max_en_s0 = drain_max_write_s0
      || (walk_regs_drain_valid && (walk_regs_drain_cycles > drain_max_s1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_max_s1 <= '0;
    end else if (drain_max_en_s0) begin
      if (walk_regs_drain_valid && (walk_regs_drain_cycles > drain_max_kept_s0)) begin
        drain_max_s1 <= walk_regs_drain_cycles;
      end else begin
        drain_max_s1 <= drain_max_kept_s0;
      end
    end
  end

endmodule
