module hrl_walk
  import hrl_pkg::*;
#(
    parameter build_e BUILD = BUILD_F
) (
    input logic clk,
    input logic rst_n,

    input  frame_desc_t ctl_walk_frame,
    input  logic        ctl_walk_frame_valid,
    output logic        walk_ctl_frame_take,
    output logic        walk_ctl_release,
    output logic        walk_ctl_release_ctx,
    output logic        walk_ctl_active,

    input  cell_t                   store_cell_rdata    [  NUM_CTX][NUM_BANKS],
    output logic                    walk_store_cell_ctx,
    output logic  [  NUM_BANKS-1:0] walk_store_cell_en,
    output logic  [  NUM_BANKS-1:0] walk_store_cell_we,
    output logic  [CELL_ADDR_W-1:0] walk_store_cell_addr[NUM_BANKS],

    input  hit_row_t                   store_walk_row_rdata,
    input  payload_ptr_t               hitbuf_walk_ptr_rdata,
    output logic                       walk_store_row_en,
    output logic                       walk_store_row_ctx,
    output logic         [  HIT_W-1:0] walk_store_row_addr,
    output logic         [NUM_CTX-1:0] walk_store_row_sel,

    output bank_gate_t walk_store_bank_gate,

    input  logic [MAX_HITS-1:0] pend_walk_pending   [NUM_CTX],
    input  logic [ NUM_CTX-1:0] pend_walk_cand_valid,
    input  logic [   HIT_W-1:0] pend_walk_cand      [NUM_CTX],
    output logic [ NUM_CTX-1:0] walk_pend_clear_en,
    output logic [   HIT_W-1:0] walk_pend_clear_hit,

    output logic        walk_emit_frame_start,
    output frame_desc_t walk_emit_frame,
    output logic        walk_emit_hit_valid,
    output walk_hit_t   walk_emit_hit,
    output logic        walk_emit_frame_end
);

  localparam int unsigned ROW_CELLS = 3;
  localparam int unsigned NUM_NEIGHBORS = 2 * ROW_CELLS;
  localparam logic [CH_W-1:0] CHANNEL_LAST = CH_W'(NUM_CHANNELS - 1);
  localparam logic [BIN_W-1:0] BIN_LAST = BIN_W'(NUM_BINS - 1);

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_LOAD,
    WALK_SLOT
  } walk_state_e;

  typedef enum logic [2:0] {
    PHASE_C0,
    PHASE_C1,
    PHASE_C2,
    PHASE_C3,
    PHASE_C4
  } slot_phase_e;

  typedef enum logic [2:0] {
    NEXT_NONE,
    NEXT_NEIGHBOR,
    NEXT_RETURN,
    NEXT_ENTRY,
    NEXT_FRAME
  } next_kind_e;

  // hit number and the cell it owns
  typedef struct packed {
    logic [HIT_W-1:0] hit;
    logic [CH_W-1:0]  channel;
    logic [BIN_W-1:0] bin;
  } cell_hit_t;

  typedef struct packed {
    logic      ctx;
    cell_hit_t position;
    side_e     side;
  } next_hit_t;

  typedef struct packed {
    logic                    ctx;
    cell_hit_t               position;
    logic                    collision;
    logic [HIT_CHARGE_W-1:0] charge;
    logic [SAMPLE_W-1:0]     peak;
    payload_ptr_t            ptr;
    logic                    entry;
    side_e                   side;
    logic                    frame_first;
  } slot_hit_t;

  walk_state_e                   state;
  walk_state_e                   state_next;
  slot_phase_e                   phase;
  slot_phase_e                   phase_next;

  logic                          slot_valid_s0;
  slot_hit_t                     slot_hit_s0;
  frame_desc_t                   frame_s0;
  logic        [HIT_COUNT_W-1:0] visited_s1;
  logic                          frame_last_s2;

  cell_t                         up_cell_s2        [ROW_CELLS];
  logic                          neighbor_found_s3;
  cell_hit_t                     neighbor_cell_s3;
  logic                          return_valid_s3;
  cell_hit_t                     return_cell_s3;
  logic                          return_ok_s3;

  next_kind_e                    next_kind_s4;
  next_kind_e                    next_choice_kind;
  next_hit_t                     next_s4;
  next_hit_t                     next_choice;
  logic                          frame_done_s4;
  logic                          hit_valid_s4;
  walk_hit_t                     hit_s4;

  logic                          take_s0;
  logic                          release_s0;
  logic                          release_ctx_s0;
  logic                          frame_end_s0;
  logic                          frame_start_s1;
  logic                          active_s0;

  // slot phases
  logic                          in_slot;
  logic                          phase_c0;
  logic                          phase_c1;
  logic                          phase_c2;
  logic                          phase_c3;
  logic                          phase_c4;
  logic                          slot_busy;
  logic                          slot_access;
  logic                          slot_load;

  assign in_slot = state == WALK_SLOT;
  assign phase_c0 = in_slot && phase == PHASE_C0;
  assign phase_c1 = in_slot && phase == PHASE_C1;
  assign phase_c2 = in_slot && phase == PHASE_C2;
  assign phase_c3 = in_slot && phase == PHASE_C3;
  assign phase_c4 = in_slot && phase == PHASE_C4;
  assign slot_busy = in_slot && slot_valid_s0;
  assign slot_access = slot_busy && !slot_hit_s0.collision;
  assign slot_load = phase_c4 || state == WALK_LOAD;

  // next frame entry
  logic               frame_ctx;
  logic [  HIT_W-1:0] frame_cand;
  logic               frame_ready;
  logic               frame_empty;
  logic               idle_open;
  logic               idle_pass;
  logic               idle_start;
  logic [NUM_CTX-1:0] cand_pending;

  // The candidate of each context is checked before the context bit from ctl picks one, so that
  // late input drives a two-way select and not the select of the whole pending register.
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_cand_pending
    assign cand_pending[ctx] = pend_walk_cand_valid[ctx]
        && pend_walk_pending[ctx][pend_walk_cand[ctx]];
  end

  assign frame_ctx   = ctl_walk_frame.ctx;
  assign frame_cand  = pend_walk_cand[frame_ctx];
  assign frame_empty = ctl_walk_frame.hits == '0;
  assign frame_ready = ctl_walk_frame_valid && !frame_empty && cand_pending[frame_ctx];

  // While a take pulse is out, ctl still shows the frame just taken.
  assign idle_open   = state == WALK_IDLE && !take_s0;
  assign idle_pass   = idle_open && ctl_walk_frame_valid && frame_empty;
  assign idle_start  = idle_open && frame_ready;

  // neighbor geometry
  logic [CH_W-1:0] channel_up;
  logic [CH_W-1:0] channel_down;
  logic row_up_ok;
  logic row_down_ok;
  logic [BIN_W-1:0] row_bin[ROW_CELLS];
  logic [ROW_CELLS-1:0] row_bin_ok;
  logic [BANK_W-1:0] row_bank[ROW_CELLS];
  logic [CELL_ADDR_W-1:0] row_addr[ROW_CELLS];
  logic [ROW_CELLS-1:0] row_read_en;
  logic [BANK_W-1:0] own_bank;
  logic [CELL_ADDR_W-1:0] own_addr;
  logic own_clear_en;

  assign channel_up = slot_hit_s0.position.channel + CH_W'(1);
  assign channel_down = slot_hit_s0.position.channel - CH_W'(1);
  assign row_up_ok = slot_hit_s0.position.channel != CHANNEL_LAST;
  assign row_down_ok = slot_hit_s0.position.channel != '0;

  assign row_bin[0] = slot_hit_s0.position.bin;
  assign row_bin[1] = slot_hit_s0.position.bin - BIN_W'(1);
  assign row_bin[2] = slot_hit_s0.position.bin + BIN_W'(1);
  assign row_bin_ok[0] = 1'b1;
  assign row_bin_ok[1] = slot_hit_s0.position.bin != '0;
  assign row_bin_ok[2] = slot_hit_s0.position.bin != BIN_LAST;

  assign own_bank = cell_bank(slot_hit_s0.position.channel, slot_hit_s0.position.bin);
  assign own_addr = cell_addr(slot_hit_s0.position.channel, slot_hit_s0.position.bin);
  assign own_clear_en = slot_access && phase_c0;

  // Both neighbor rows have the parity of channel_up, so one bank set serves C0 and C1.
  always_comb begin
    for (int column = 0; column < ROW_CELLS; column++) begin
      row_bank[column] = cell_bank(channel_up, row_bin[column]);
      if (phase == PHASE_C0) begin
        row_addr[column] = cell_addr(channel_up, row_bin[column]);
      end else begin
        row_addr[column] = cell_addr(channel_down, row_bin[column]);
      end
      row_read_en[column] = slot_access
          && row_bin_ok[column]
          && ((phase_c0 && row_up_ok) || (phase_c1 && row_down_ok));
    end
  end

  // bank requests
  always_comb begin
    walk_store_cell_en = '0;
    walk_store_cell_we = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      walk_store_cell_addr[bank] = own_addr;
    end
    for (int column = 0; column < ROW_CELLS; column++) begin
      if (row_read_en[column]) begin
        walk_store_cell_en[row_bank[column]]   = 1'b1;
        walk_store_cell_addr[row_bank[column]] = row_addr[column];
      end
    end
    if (own_clear_en) begin
      walk_store_cell_en[own_bank] = 1'b1;
      walk_store_cell_we[own_bank] = 1'b1;
    end
  end

  assign walk_store_cell_ctx = slot_hit_s0.ctx;

  // pend clear
  always_comb begin
    walk_pend_clear_en = '0;
    walk_pend_clear_en[slot_hit_s0.ctx] = slot_busy && phase_c0;
  end

  assign walk_pend_clear_hit = slot_hit_s0.position.hit;

  // CH+1 row capture
  always_ff @(posedge clk) begin
    if (slot_access && phase_c1) begin
      for (int column = 0; column < ROW_CELLS; column++) begin
        up_cell_s2[column].valid <= store_cell_rdata[slot_hit_s0.ctx][row_bank[column]].valid
            && row_up_ok
            && row_bin_ok[column];
        up_cell_s2[column].hit <= store_cell_rdata[slot_hit_s0.ctx][row_bank[column]].hit;
      end
    end
  end

  // neighbor search
  logic [NUM_NEIGHBORS-1:0] neighbor_valid;
  cell_hit_t neighbor_cell[NUM_NEIGHBORS];
  logic [NUM_NEIGHBORS-1:0] first_onehot;
  logic [NUM_NEIGHBORS-1:0] second_onehot;
  logic [NUM_NEIGHBORS-1:0] rest_valid;
  cell_hit_t first_cell;
  cell_hit_t second_cell;

  always_comb begin
    for (int column = 0; column < ROW_CELLS; column++) begin
      neighbor_valid[column] = up_cell_s2[column].valid && slot_access;
      neighbor_cell[column].hit = up_cell_s2[column].hit;
      neighbor_cell[column].channel = channel_up;
      neighbor_cell[column].bin = row_bin[column];

      neighbor_valid[ROW_CELLS+column] = store_cell_rdata[slot_hit_s0.ctx][row_bank[column]].valid
          && row_down_ok
          && row_bin_ok[column]
          && slot_access;
      neighbor_cell[ROW_CELLS+column].hit = store_cell_rdata[slot_hit_s0.ctx][row_bank[column]].hit;
      neighbor_cell[ROW_CELLS+column].channel = channel_down;
      neighbor_cell[ROW_CELLS+column].bin = row_bin[column];
    end

    first_onehot = neighbor_valid & (~neighbor_valid + NUM_NEIGHBORS'(1));
    rest_valid = neighbor_valid & ~first_onehot;
    second_onehot = rest_valid & (~rest_valid + NUM_NEIGHBORS'(1));

    first_cell = '0;
    second_cell = '0;
    for (int index = 0; index < NUM_NEIGHBORS; index++) begin
      if (first_onehot[index]) begin
        first_cell = first_cell | neighbor_cell[index];
      end
      if (second_onehot[index]) begin
        second_cell = second_cell | neighbor_cell[index];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      neighbor_found_s3 <= 1'b0;
    end else if (phase_c2) begin
      neighbor_found_s3 <= |neighbor_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_c2 && |neighbor_valid) begin
      neighbor_cell_s3 <= first_cell;
    end
  end

  // return register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid_s3 <= 1'b0;
    end else if (phase_c2 && slot_busy && slot_hit_s0.entry) begin
      return_valid_s3 <= |rest_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_c2 && slot_busy && slot_hit_s0.entry && |rest_valid) begin
      return_cell_s3 <= second_cell;
    end
  end

  // The return choice is registered, so that it steers the row address and the row gate from a
  // flop. An entry slot never takes the return hit, and the walked context's pend bits change
  // only in C0, so the C2 sample holds through C4.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_ok_s3 <= 1'b0;
    end else if (phase_c2) begin
      return_ok_s3 <= !slot_hit_s0.entry && return_valid_s3
          && pend_walk_pending[slot_hit_s0.ctx][return_cell_s3.hit];
    end
  end

  // visit count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visited_s1 <= '0;
    end else if (slot_busy && phase_c0) begin
      if (slot_hit_s0.frame_first) begin
        visited_s1 <= HIT_COUNT_W'(1);
      end else begin
        visited_s1 <= visited_s1 + HIT_COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_last_s2 <= 1'b0;
    end else if (phase_c1) begin
      frame_last_s2 <= visited_s1 == frame_s0.hits;
    end
  end

  // next hit choice
  logic cand_ok;
  logic end_first;
  logic second_follows;
  logic end_cluster;

  assign cand_ok = pend_walk_cand_valid[slot_hit_s0.ctx]
      && pend_walk_pending[slot_hit_s0.ctx][pend_walk_cand[slot_hit_s0.ctx]];
  assign end_first = slot_hit_s0.side == SIDE_FIRST && !neighbor_found_s3;
  assign second_follows = end_first && return_ok_s3;
  assign end_cluster = !neighbor_found_s3 && !second_follows;

  // The address mux is steered by flops only. The pend re-check of the
  // candidate gates the request and does not reach the address.
  always_comb begin
    next_choice.ctx = slot_hit_s0.ctx;
    next_choice.side = SIDE_FIRST;
    next_choice.position = '0;
    if (frame_last_s2) begin
      next_choice_kind = frame_ready ? NEXT_FRAME : NEXT_NONE;
      next_choice.ctx = frame_ctx;
      next_choice.position.hit = frame_cand;
    end else if (neighbor_found_s3) begin
      next_choice_kind = NEXT_NEIGHBOR;
      next_choice.side = slot_hit_s0.side;
      next_choice.position = neighbor_cell_s3;
    end else if (second_follows) begin
      next_choice_kind = NEXT_RETURN;
      next_choice.side = SIDE_SECOND;
      next_choice.position = return_cell_s3;
    end else begin
      next_choice_kind = cand_ok ? NEXT_ENTRY : NEXT_NONE;
      next_choice.position.hit = pend_walk_cand[slot_hit_s0.ctx];
    end
  end

  // table row gates
  // The gate of a table row follows the walk's row read without its pend checks (cand_ok and
  // frame_ready), so that it depends on flops only. It may open with no read, never the reverse.
  logic frame_offered;
  logic [NUM_CTX-1:0] row_sel;

  assign frame_offered = ctl_walk_frame_valid && !frame_empty;

  always_comb begin
    for (int x = 0; x < NUM_CTX; x++) begin
      row_sel[x] = (idle_open && frame_offered && frame_ctx == 1'(x))
          || (phase_c3 && (frame_last_s2 ? frame_offered && frame_ctx == 1'(x)
                                         : slot_hit_s0.ctx == 1'(x)));
    end
  end

  assign walk_store_row_sel = row_sel;

  // hit table and pointer table read
  always_comb begin
    if (state == WALK_IDLE) begin
      walk_store_row_en   = idle_start;
      walk_store_row_ctx  = frame_ctx;
      walk_store_row_addr = frame_cand;
    end else begin
      walk_store_row_en   = phase_c3 && next_choice_kind != NEXT_NONE;
      walk_store_row_ctx  = next_choice.ctx;
      walk_store_row_addr = next_choice.position.hit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_kind_s4  <= NEXT_NONE;
      frame_done_s4 <= 1'b0;
    end else if (idle_start) begin
      next_kind_s4  <= NEXT_FRAME;
      frame_done_s4 <= 1'b0;
    end else if (phase_c3) begin
      next_kind_s4  <= next_choice_kind;
      frame_done_s4 <= frame_last_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (idle_start) begin
      next_s4.ctx          <= frame_ctx;
      next_s4.position     <= '0;
      next_s4.position.hit <= frame_cand;
      next_s4.side         <= SIDE_FIRST;
    end else if (phase_c3) begin
      next_s4.ctx <= next_choice.ctx;
      next_s4.position <= next_choice.position;
      next_s4.side <= next_choice.side;
    end
  end

  // visited hit to emit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_valid_s4 <= 1'b0;
    end else begin
      hit_valid_s4 <= phase_c3 && slot_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_c3 && slot_valid_s0) begin
      hit_s4.hit            <= slot_hit_s0.position.hit;
      hit_s4.channel        <= slot_hit_s0.position.channel;
      hit_s4.bin            <= slot_hit_s0.position.bin;
      hit_s4.collision      <= slot_hit_s0.collision;
      hit_s4.charge         <= slot_hit_s0.charge;
      hit_s4.peak           <= slot_hit_s0.peak;
      hit_s4.ptr            <= slot_hit_s0.ptr;
      hit_s4.entry          <= slot_hit_s0.entry;
      hit_s4.side           <= slot_hit_s0.side;
      hit_s4.end_first      <= end_first;
      hit_s4.second_follows <= second_follows;
      hit_s4.end_cluster    <= end_cluster;
    end
  end

  // slot hit load
  logic next_from_position;
  payload_ptr_t row_ptr;
  logic [CH_W-1:0] load_channel;
  logic [BIN_W-1:0] load_bin;
  logic load_collision;
  logic load_access;

  assign next_from_position = next_kind_s4 == NEXT_NEIGHBOR || next_kind_s4 == NEXT_RETURN;

  // Neighbor and return hits own their cell, so their position comes from the bank read and
  // their collision flag is clear.
  assign load_channel = next_from_position ? next_s4.position.channel
      : store_walk_row_rdata.channel;
  assign load_bin = next_from_position ? next_s4.position.bin : store_walk_row_rdata.bin;
  assign load_collision = !next_from_position && store_walk_row_rdata.collision;
  assign load_access = next_kind_s4 != NEXT_NONE && !load_collision;

  generate
    if (BUILD == BUILD_F) begin : g_ptr
      assign row_ptr = hitbuf_walk_ptr_rdata;
    end else begin : g_no_ptr
      assign row_ptr = '0;
      // the pointer table is absent in S and its port is tied off
      logic unused_ptr;
      assign unused_ptr = ^hitbuf_walk_ptr_rdata;
    end
  endgenerate

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_s0 <= 1'b0;
    end else if (slot_load) begin
      slot_valid_s0 <= next_kind_s4 != NEXT_NONE;
    end
  end

  // The register is reset because it drives the context and address of the bank requests.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_hit_s0 <= '0;
    end else if (slot_load && next_kind_s4 != NEXT_NONE) begin
      slot_hit_s0.ctx              <= next_s4.ctx;
      slot_hit_s0.position.hit     <= next_s4.position.hit;
      slot_hit_s0.position.channel <= load_channel;
      slot_hit_s0.position.bin     <= load_bin;
      slot_hit_s0.collision        <= load_collision;
      slot_hit_s0.charge           <= store_walk_row_rdata.charge;
      slot_hit_s0.peak             <= store_walk_row_rdata.peak;
      slot_hit_s0.ptr              <= row_ptr;
      slot_hit_s0.entry            <= !next_from_position;
      slot_hit_s0.side             <= next_s4.side;
      slot_hit_s0.frame_first      <= next_kind_s4 == NEXT_FRAME;
    end
  end

  // bank gates
  // Each bank gate is loaded one cycle ahead of the slot's access to that bank, at the slot load
  // for the own clear and the channel + 1 row of C0 and in C0 for the channel - 1 row of C1. The
  // C1 set comes from the slot hit itself, because at the last channel C0 reads no row at all.
  function automatic logic [NUM_BANKS-1:0] row_banks(input logic [CH_W-1:0] channel,
                                                     input logic [BIN_W-1:0] bin);
    logic [NUM_BANKS-1:0] banks;
    banks = '0;
    banks[cell_bank(channel, bin)] = 1'b1;
    if (bin != '0) begin
      banks[cell_bank(channel, bin-BIN_W'(1))] = 1'b1;
    end
    if (bin != BIN_LAST) begin
      banks[cell_bank(channel, bin+BIN_W'(1))] = 1'b1;
    end
    return banks;
  endfunction

  bank_gate_t bank_gate_next;
  bank_gate_t bank_gate_s0;

  always_comb begin
    bank_gate_next = '0;
    if (slot_load && load_access) begin
      bank_gate_next[next_s4.ctx][cell_bank(load_channel, load_bin)] = 1'b1;
      if (load_channel != CHANNEL_LAST) begin
        bank_gate_next[next_s4.ctx] = bank_gate_next[next_s4.ctx] |
            row_banks(load_channel + CH_W'(1), load_bin);
      end
    end else if (phase_c0 && slot_access && row_down_ok) begin
      bank_gate_next[slot_hit_s0.ctx] = row_banks(channel_down, slot_hit_s0.position.bin);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_gate_s0 <= '0;
    end else if (slot_load || phase_c0 || phase_c1) begin
      bank_gate_s0 <= bank_gate_next;
    end
  end

  assign walk_store_bank_gate = bank_gate_s0;

  // walk state
  always_comb begin
    state_next = state;
    phase_next = phase;
    unique case (state)
      WALK_IDLE: begin
        if (idle_start) begin
          state_next = WALK_LOAD;
        end
      end
      WALK_LOAD: begin
        state_next = WALK_SLOT;
        phase_next = PHASE_C0;
      end
      WALK_SLOT: begin
        unique case (phase)
          PHASE_C0: phase_next = PHASE_C1;
          PHASE_C1: phase_next = PHASE_C2;
          PHASE_C2: phase_next = PHASE_C3;
          PHASE_C3: phase_next = PHASE_C4;
          default: begin
            phase_next = PHASE_C0;
            if (frame_done_s4 && next_kind_s4 == NEXT_NONE) begin
              state_next = WALK_IDLE;
            end
          end
        endcase
      end
      default: state_next = WALK_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= WALK_IDLE;
      phase     <= PHASE_C0;
      active_s0 <= 1'b0;
    end else begin
      state     <= state_next;
      phase     <= phase_next;
      active_s0 <= state_next == WALK_SLOT;
    end
  end

  // frame descriptor
  logic frame_take;

  assign frame_take = (slot_busy && phase_c0 && slot_hit_s0.frame_first) || idle_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_s0 <= '0;
    end else if (frame_take) begin
      frame_s0 <= ctl_walk_frame;
    end
  end

  // frame events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_s0        <= 1'b0;
      release_s0     <= 1'b0;
      frame_end_s0   <= 1'b0;
      frame_start_s1 <= 1'b0;
    end else begin
      take_s0        <= (slot_load && next_kind_s4 == NEXT_FRAME) || idle_pass;
      release_s0     <= (phase_c4 && frame_done_s4) || idle_pass;
      frame_end_s0   <= (phase_c4 && frame_done_s4) || idle_pass;
      frame_start_s1 <= frame_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_ctx_s0 <= 1'b0;
    end else if (idle_pass) begin
      release_ctx_s0 <= frame_ctx;
    end else if (phase_c4 && frame_done_s4) begin
      release_ctx_s0 <= frame_s0.ctx;
    end
  end

  // outputs
  assign walk_ctl_frame_take = take_s0;
  assign walk_ctl_release = release_s0;
  assign walk_ctl_release_ctx = release_ctx_s0;
  assign walk_ctl_active = active_s0;

  assign walk_emit_frame_start = frame_start_s1;
  assign walk_emit_frame = frame_s0;
  assign walk_emit_hit_valid = hit_valid_s4;
  assign walk_emit_hit = hit_s4;
  assign walk_emit_frame_end = frame_end_s0;

endmodule
