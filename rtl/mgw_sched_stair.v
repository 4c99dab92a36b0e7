// Staircase step sequencer

`include "mgw_defs.vh"

module mgw_sched_stair #(
    parameter GROUPS  = 4,
    parameter GROUP_W = 11,
    parameter LO_W    = 10
) (
    input wire clk,
    input wire rst_n,

    input  wire                       sc_done,
    input  wire [`MGW_SC_BLOCK_W-1:0] fill_rec_block,
    input  wire [     `MGW_SEQ_W-1:0] fill_rec_seq,
    input  wire [   `MGW_STAMP_W-1:0] fill_rec_stamp,
    // The scale and the product-mode fields have no reader here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `MGW_CFG_W-1:0] fill_rec_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       chain_break,
    output wire                       flush_end,

    output wire                  read_valid,
    output reg  [`MGW_TAG_W-1:0] read_tag,

    input wire                      count_valid,
    input wire                      count_first,
    // Only the pair, decode, stripe, force and write enables of a returned tag are needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [    `MGW_TAG_W-1:0] count_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [    `MGW_CNT_W-1:0] count_fails,
    input wire [    `MGW_CNT_W-1:0] count_vetoes,
    input wire [GROUPS*GROUP_W-1:0] count_ones,
    input wire [GROUPS*GROUP_W-1:0] count_zeros,
    input wire [   GROUPS*LO_W-1:0] count_ones_lo,
    input wire [   GROUPS*LO_W-1:0] count_zeros_lo,

    output wire                       copy_valid,
    output wire [`MGW_SC_BLOCK_W-1:0] copy_block,
    output wire [     `MGW_SEQ_W-1:0] copy_seq,
    output wire [   `MGW_STAMP_W-1:0] copy_stamp,
    output wire [                3:0] copy_decodes,
    output wire                       copy_chain_start,
    output wire                       copy_chain_end,
    output wire                       copy_status_valid,
    output wire [     `MGW_CNT_W-1:0] copy_fails,
    output wire                       copy_forced,

    output wire                   half_valid,
    output wire [`MGW_ITER_W-1:0] half_iter,
    output wire [ `MGW_CNT_W-1:0] half_fails,
    output wire [ `MGW_CNT_W-1:0] half_vetoes,
    output wire                   corr_valid,
    output wire [`MGW_CORR_W-1:0] corr_ones,
    output wire [`MGW_CORR_W-1:0] corr_zeros
);

  localparam integer BLOCK_W = `MGW_SC_BLOCK_W;
  localparam integer SEQ_W = `MGW_SEQ_W;
  localparam integer STAMP_W = `MGW_STAMP_W;
  localparam integer CNT_W = `MGW_CNT_W;
  localparam integer CORR_W = `MGW_CORR_W;
  localparam integer TAG_W = `MGW_TAG_W;
  localparam integer ITER_W = `MGW_ITER_W;
  localparam integer WEIGHT_W = `MGW_WEIGHT_W;
  localparam integer THRESH_W = `MGW_THRESH_W;
  localparam integer ENTRIES = `MGW_SC_STORE_SLOTS;
  localparam integer INDEX_W = 3;
  localparam integer PHASE_W = 5;
  localparam integer WAIT_W = 6;
  localparam integer LAST_PHASE_N = `MGW_SC_STEP - 1;
  localparam [PHASE_W-1:0] LAST_PHASE = LAST_PHASE_N[PHASE_W-1:0];
  localparam integer LAST_STRIPE_N = `MGW_SC_TILES - 1;
  localparam [2:0] LAST_STRIPE = LAST_STRIPE_N[2:0];
  localparam integer FLUSH_STEPS_N = `MGW_SC_FLUSH_STEPS;
  localparam [2:0] FLUSH_STEPS = FLUSH_STEPS_N[2:0];
  localparam integer COPY_BACK_N = `MGW_SC_COPY_STEP;
  localparam [2:0] COPY_BACK = COPY_BACK_N[2:0];
  localparam [2:0] POSITION_MAX = 3'd7;
  localparam [2:0] FIRST_BACK = 3'd4;

  // The copy command leaves 3 cycles before the first copy read, C = T + COPY_OFS, and the step
  // starts REQ_LEAD + 1 cycles after its go.
  localparam integer COPY_WAIT_N = `MGW_FB_REQ_LEAD + `MGW_SC_COPY_OFS - 3;
  localparam [WAIT_W-1:0] COPY_WAIT = COPY_WAIT_N[WAIT_W-1:0];
  localparam integer STATUS_PIPE = 6;

  // Block records
  // Each completed block takes the record after the last one taken, whatever its number, so a
  // record is reloaded only 8 completions later. The blocks of a chain have consecutive numbers
  // and records, which are one offset apart. A record is last read by its block's copy status,
  // 3 cycles after C_j, and the next load of it comes at least 9 cycles after that, so the
  // records have no reset.
  reg [SEQ_W-1:0] ring_seq[0:ENTRIES-1];
  reg [STAMP_W-1:0] ring_stamp[0:ENTRIES-1];
  reg [2:0] ring_iters[0:ENTRIES-1];
  reg [2:0] ring_window[0:ENTRIES-1];
  reg [4*WEIGHT_W-1:0] ring_weights[0:ENTRIES-1];
  reg [4*THRESH_W-1:0] ring_thresholds[0:ENTRIES-1];
  reg [ENTRIES-1:0] ring_start;
  reg [ENTRIES-1:0] ring_end;
  reg [ENTRIES-1:0] ring_forced;
  reg [3:0] ring_decodes[0:ENTRIES-1];
  reg [CNT_W-1:0] ring_fails[0:ENTRIES-1];
  reg [CORR_W-1:0] ring_ones[0:ENTRIES-1];
  reg [CORR_W-1:0] ring_zeros[0:ENTRIES-1];

  // Chain state
  reg chain_new_reg;
  reg chain_live_reg;
  reg [INDEX_W-1:0] last_index_reg;
  reg [INDEX_W-1:0] offset_reg;
  reg flush_pend_reg;
  reg flush_end_reg;
  reg start_reg;
  reg start_first_reg;
  reg [BLOCK_W-1:0] start_block_reg;
  reg [INDEX_W-1:0] go_index_reg;
  reg [INDEX_W-1:0] go_pair_index_reg;

  // Step state
  reg run_reg;
  reg [PHASE_W-1:0] phase_reg;
  reg [BLOCK_W-1:0] step_reg;
  reg [INDEX_W-1:0] step_index_reg;
  reg [2:0] flush_reg;
  reg [2:0] position_reg;

  wire break_now = chain_break && chain_live_reg;

  // Start a step
  // A block's step goes in the cycle after sc_done. A flush step goes once the running step has
  // issued its last request, and never before the cycle after the break.
  wire engine_free = !run_reg || (phase_reg == LAST_PHASE);
  wire flush_go = flush_pend_reg && engine_free && !start_reg;
  wire go = start_reg || flush_go;

  wire [BLOCK_W-1:0] step_next = start_reg ? start_block_reg : step_reg + 1'b1;
  wire [INDEX_W-1:0] step_index_next = go_index_reg;
  wire [2:0] flush_next = start_reg ? 3'd0 : flush_reg + 1'b1;
  wire [2:0] position_step = (position_reg == POSITION_MAX) ? POSITION_MAX : position_reg + 1'b1;
  wire [2:0] position_next = (start_reg && start_first_reg) ? 3'd0 : position_step;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
      phase_reg <= {PHASE_W{1'b0}};
      step_reg <= {BLOCK_W{1'b0}};
      step_index_reg <= {INDEX_W{1'b0}};
      flush_reg <= 3'd0;
      position_reg <= 3'd0;
    end else if (go) begin
      run_reg <= 1'b1;
      phase_reg <= {PHASE_W{1'b0}};
      step_reg <= step_next;
      step_index_reg <= step_index_next;
      flush_reg <= flush_next;
      position_reg <= position_next;
    end else if (run_reg) begin
      run_reg   <= (phase_reg != LAST_PHASE);
      phase_reg <= phase_reg + 1'b1;
    end
  end

  // Take the record after the last one
  // A chain's first block takes the record after the last one used, and the other blocks of the
  // chain follow from their numbers through the chain's offset.
  wire [INDEX_W-1:0] fill_index = chain_new_reg ? last_index_reg + 1'b1 :
      fill_rec_block[INDEX_W-1:0] + offset_reg;

  // Follow the chain
  always @(posedge clk) begin
    if (!rst_n) begin
      chain_new_reg   <= 1'b1;
      chain_live_reg  <= 1'b0;
      last_index_reg  <= {INDEX_W{1'b1}};
      offset_reg      <= {INDEX_W{1'b0}};
      flush_pend_reg  <= 1'b0;
      start_reg       <= 1'b0;
      start_first_reg <= 1'b0;
      start_block_reg <= {BLOCK_W{1'b0}};
    end else begin
      start_reg <= sc_done;
      if (sc_done) begin
        chain_new_reg   <= 1'b0;
        chain_live_reg  <= 1'b1;
        last_index_reg  <= fill_index;
        offset_reg      <= fill_index - fill_rec_block[INDEX_W-1:0];
        start_first_reg <= chain_new_reg;
        start_block_reg <= fill_rec_block;
      end
      if (break_now) begin
        chain_live_reg <= 1'b0;
        flush_pend_reg <= 1'b1;
      end
      if (flush_go && (flush_next == FLUSH_STEPS)) begin
        flush_pend_reg <= 1'b0;
      end
      if (flush_end_reg) begin
        chain_new_reg <= 1'b1;
      end
    end
  end

  // Keep the records of the next step and of its first slot's pair
  // The first slot is planned in the cycle of the go, so its record comes from a register rather
  // than through the step select and a subtraction.
  always @(posedge clk) begin
    if (!rst_n) begin
      go_index_reg      <= {INDEX_W{1'b0}};
      go_pair_index_reg <= {INDEX_W{1'b0}} - FIRST_BACK;
    end else if (sc_done) begin
      go_index_reg      <= fill_index;
      go_pair_index_reg <= fill_index - FIRST_BACK;
    end else if (go) begin
      go_index_reg      <= go_index_reg + 1'b1;
      go_pair_index_reg <= go_pair_index_reg + 1'b1;
    end
  end

  // Signal the flush end in F - 1
  always @(posedge clk) begin
    if (!rst_n) begin
      flush_end_reg <= 1'b0;
    end else begin
      flush_end_reg <= run_reg && (flush_reg == FLUSH_STEPS) && (phase_reg == {PHASE_W{1'b0}});
    end
  end

  assign flush_end = flush_end_reg;

  // Pick the slot to plan
  // Each slot is planned in the cycle before its first request.
  wire load_slot = go || (run_reg && (phase_reg[2:0] == LAST_STRIPE) && (phase_reg[4:3] != 2'd3));
  wire [1:0] plan_slot = go ? 2'd0 : phase_reg[4:3] + 1'b1;
  wire [BLOCK_W-1:0] plan_step = go ? step_next : step_reg;
  wire [2:0] plan_flush = go ? flush_next : flush_reg;
  wire [2:0] plan_position = go ? position_next : position_reg;

  // Look up the pair and decode of the slot
  reg [2:0] plan_back;
  reg [2:0] plan_decode;

  always @* begin
    case (plan_slot)
      2'd0: begin
        plan_back   = FIRST_BACK;
        plan_decode = 3'd3;
      end
      2'd1: begin
        plan_back   = 3'd2;
        plan_decode = 3'd2;
      end
      2'd2: begin
        plan_back   = 3'd0;
        plan_decode = 3'd1;
      end
      default: begin
        plan_back   = 3'd5;
        plan_decode = 3'd4;
      end
    endcase
  end

  wire [BLOCK_W-1:0] plan_pair = plan_step - {1'b0, plan_back};
  wire [INDEX_W-1:0] pair_index = go ? go_pair_index_reg : step_index_reg - plan_back;
  wire [2:0] pair_iters = ring_iters[pair_index];
  wire [2:0] pair_window = ring_window[pair_index];
  wire [4*WEIGHT_W-1:0] pair_weights = ring_weights[pair_index];
  wire [4*THRESH_W-1:0] pair_thresholds = ring_thresholds[pair_index];

  // Decide whether the slot decodes
  // Both blocks must be in the chain, the pair must not be the chain's first block, and the
  // decode must be within the pair's N. The position counts the steps since the chain's first
  // block and stops at 7, so block k - m is in the chain for flush <= m <= position.
  wire blocks_in = (plan_flush <= plan_back) && ({1'b0, plan_back} + 4'd1 <= {1'b0, plan_position});
  wire plan_run = blocks_in && (plan_decode <= pair_iters);
  wire plan_first_lo = (plan_decode == 3'd1) && ({1'b0, plan_back} + 4'd1 == {1'b0, plan_position});

  // Force the slot of pair c + 1's first decode in a chain of one block, so that B_c is
  // written before its copy.
  wire plan_force = (plan_slot == 2'd2) && (plan_flush == 3'd1) && (plan_position == 3'd1);

  wire [1:0] decode_index = plan_decode[1:0] - 1'b1;
  wire [WEIGHT_W-1:0] plan_weight = pair_weights[decode_index*WEIGHT_W+:WEIGHT_W];
  wire [THRESH_W-1:0] plan_thresh = pair_thresholds[decode_index*THRESH_W+:THRESH_W];
  wire plan_veto = (plan_decode <= pair_window);

  // Hold the slot plan
  // A forced slot carries zero weight, threshold and veto, which the lanes ignore under FORCE.
  reg slot_run_reg;
  reg slot_force_reg;
  reg slot_first_lo_reg;
  reg slot_first_hi_reg;
  reg slot_we_hi_reg;
  reg [BLOCK_W-1:0] slot_pair_reg;
  reg [1:0] slot_decode_reg;
  reg [WEIGHT_W-1:0] slot_weight_reg;
  reg [THRESH_W-1:0] slot_thresh_reg;
  reg slot_veto_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_run_reg <= 1'b0;
    end else if (load_slot) begin
      slot_run_reg <= plan_run || plan_force;
    end
  end

  always @(posedge clk) begin
    if (load_slot) begin
      slot_force_reg    <= plan_force;
      slot_first_lo_reg <= plan_first_lo || plan_force;
      slot_first_hi_reg <= (plan_decode == 3'd1);
      slot_we_hi_reg    <= !plan_force;
      slot_pair_reg     <= plan_pair;
      slot_decode_reg   <= decode_index;
      slot_weight_reg   <= plan_force ? {WEIGHT_W{1'b0}} : plan_weight;
      slot_thresh_reg   <= plan_force ? {THRESH_W{1'b0}} : plan_thresh;
      slot_veto_reg     <= plan_veto && !plan_force;
    end
  end

  // Request the stripe of this phase
  assign read_valid = run_reg && slot_run_reg;

  always @* begin
    read_tag                    = {TAG_W{1'b0}};
    read_tag[`MGW_TAG_STRIPE]   = {1'b0, phase_reg[2:0]};
    read_tag[`MGW_TAG_HALF]     = {2'b00, slot_decode_reg};
    read_tag[`MGW_TAG_STAIR]    = 1'b1;
    read_tag[`MGW_TAG_PAIR]     = slot_pair_reg;
    read_tag[`MGW_TAG_WE_LO]    = 1'b1;
    read_tag[`MGW_TAG_WE_HI]    = slot_we_hi_reg;
    read_tag[`MGW_TAG_FIRST_LO] = slot_first_lo_reg;
    read_tag[`MGW_TAG_FIRST_HI] = slot_first_hi_reg;
    read_tag[`MGW_TAG_FORCE]    = slot_force_reg;
    read_tag[`MGW_TAG_WEIGHT]   = slot_weight_reg;
    read_tag[`MGW_TAG_THRESH]   = slot_thresh_reg;
    read_tag[`MGW_TAG_VETO]     = slot_veto_reg;
  end

  // Add up the stripes of a slot
  // Stripe and decode are 3 and 2 bits wide in this mode. The first-stripe flag comes from a
  // register of the sequencer, so that it restarts every sum straight from a flop.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] count_stripe_tag = count_tag[`MGW_TAG_STRIPE];
  wire [3:0] count_half_tag = count_tag[`MGW_TAG_HALF];
  wire [BLOCK_W-1:0] count_pair_tag = count_tag[`MGW_TAG_PAIR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] count_stripe = count_stripe_tag[2:0];
  wire count_last = (count_stripe == LAST_STRIPE);
  reg [CNT_W-1:0] sum_fails_reg;
  reg [CNT_W-1:0] sum_vetoes_reg;
  reg [CORR_W-1:0] sum_ones_reg;
  reg [CORR_W-1:0] sum_zeros_reg;
  reg [CORR_W-1:0] sum_ones_lo_reg;
  reg [CORR_W-1:0] sum_zeros_lo_reg;
  reg [CORR_W-1:0] ones_next;
  reg [CORR_W-1:0] zeros_next;
  reg [CORR_W-1:0] ones_lo_next;
  reg [CORR_W-1:0] zeros_lo_next;

  always @* begin : p_slot_sum
    integer group;
    ones_next     = count_first ? {CORR_W{1'b0}} : sum_ones_reg;
    zeros_next    = count_first ? {CORR_W{1'b0}} : sum_zeros_reg;
    ones_lo_next  = count_first ? {CORR_W{1'b0}} : sum_ones_lo_reg;
    zeros_lo_next = count_first ? {CORR_W{1'b0}} : sum_zeros_lo_reg;
    for (group = 0; group < GROUPS; group = group + 1) begin
      ones_next = ones_next + {{(CORR_W - GROUP_W) {1'b0}}, count_ones[group*GROUP_W+:GROUP_W]};
      zeros_next = zeros_next + {{(CORR_W - GROUP_W) {1'b0}}, count_zeros[group*GROUP_W+:GROUP_W]};
      ones_lo_next = ones_lo_next + {{(CORR_W - LO_W) {1'b0}}, count_ones_lo[group*LO_W+:LO_W]};
      zeros_lo_next = zeros_lo_next + {{(CORR_W - LO_W) {1'b0}}, count_zeros_lo[group*LO_W+:LO_W]};
    end
  end

  always @(posedge clk) begin
    if (count_valid) begin
      sum_fails_reg    <= (count_first ? {CNT_W{1'b0}} : sum_fails_reg) + count_fails;
      sum_vetoes_reg   <= (count_first ? {CNT_W{1'b0}} : sum_vetoes_reg) + count_vetoes;
      sum_ones_reg     <= ones_next;
      sum_zeros_reg    <= zeros_next;
      sum_ones_lo_reg  <= ones_lo_next;
      sum_zeros_lo_reg <= zeros_lo_next;
    end
  end

  // Mark the slot finished after its last stripe
  // The record is found from the pair through the running chain's offset. The last slot of a
  // flush returns its last stripe in F + 14 and the next chain's first block completes in F + 32
  // at the earliest, so every slot finishes under its own chain's offset.
  reg finish_reg;
  reg finish_force_reg;
  reg finish_we_lo_reg;
  reg finish_we_hi_reg;
  reg [INDEX_W-1:0] finish_index_reg;
  reg [1:0] finish_decode_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      finish_reg <= 1'b0;
    end else begin
      finish_reg <= count_valid && count_last;
    end
  end

  always @(posedge clk) begin
    if (count_valid && count_last) begin
      finish_force_reg  <= count_tag[`MGW_TAG_FORCE];
      finish_we_lo_reg  <= count_tag[`MGW_TAG_WE_LO];
      finish_we_hi_reg  <= count_tag[`MGW_TAG_WE_HI];
      finish_index_reg  <= count_pair_tag[INDEX_W-1:0] + offset_reg;
      finish_decode_reg <= count_half_tag[1:0];
    end
  end

  wire [INDEX_W-1:0] finish_index = finish_index_reg;
  wire [INDEX_W-1:0] finish_prev_index = finish_index - 1'b1;
  wire [CORR_W-1:0] ones_hi = sum_ones_reg - sum_ones_lo_reg;
  wire [CORR_W-1:0] zeros_hi = sum_zeros_reg - sum_zeros_lo_reg;

  // Report each pair decode run
  // The forced slot counts in no failure or veto counter.
  reg half_valid_reg;
  reg [ITER_W-1:0] half_iter_reg;
  reg [CNT_W-1:0] half_fails_reg;
  reg [CNT_W-1:0] half_vetoes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      half_valid_reg <= 1'b0;
    end else begin
      half_valid_reg <= finish_reg && !finish_force_reg;
    end
  end

  always @(posedge clk) begin
    if (finish_reg) begin
      half_iter_reg   <= {1'b0, finish_decode_reg};
      half_fails_reg  <= sum_fails_reg;
      half_vetoes_reg <= sum_vetoes_reg;
    end
  end

  assign half_valid  = half_valid_reg;
  assign half_iter   = half_iter_reg;
  assign half_fails  = half_fails_reg;
  assign half_vetoes = half_vetoes_reg;

  // Hold the slot's record updates for a cycle
  // The decode count and forced flag are written in the cycle after the plan, because the record
  // lookup and the run decision fill the planning cycle. No read or reload of the two records
  // comes that early.
  reg tally_run_reg;
  reg tally_force_reg;
  reg [INDEX_W-1:0] tally_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tally_run_reg   <= 1'b0;
      tally_force_reg <= 1'b0;
    end else begin
      tally_run_reg   <= load_slot && plan_run;
      tally_force_reg <= load_slot && plan_force;
    end
  end

  always @(posedge clk) begin
    if (load_slot) begin
      tally_index_reg <= pair_index;
    end
  end

  wire [INDEX_W-1:0] tally_prev_index = tally_index_reg - 1'b1;

  // Select the records each update goes to
  wire [ENTRIES-1:0] tally_hit = {{(ENTRIES - 1) {1'b0}}, 1'b1} << tally_index_reg;
  wire [ENTRIES-1:0] tally_prev_hit = {{(ENTRIES - 1) {1'b0}}, 1'b1} << tally_prev_index;
  wire [ENTRIES-1:0] finish_hit = {{(ENTRIES - 1) {1'b0}}, 1'b1} << finish_index;
  wire [ENTRIES-1:0] finish_prev_hit = {{(ENTRIES - 1) {1'b0}}, 1'b1} << finish_prev_index;
  wire [ENTRIES-1:0] last_hit = {{(ENTRIES - 1) {1'b0}}, 1'b1} << last_index_reg;
  wire [ENTRIES-1:0] fill_hit = {{(ENTRIES - 1) {1'b0}}, 1'b1} << fill_index;

  // Update the block records
  // The corrected counts of a block are overwritten by every later decode that writes it, which
  // leaves those of its last writer.
  always @(posedge clk) begin : p_ring
    integer entry;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (tally_run_reg && (tally_hit[entry] || tally_prev_hit[entry])) begin
        ring_decodes[entry] <= ring_decodes[entry] + 1'b1;
      end
      if (tally_force_reg && tally_prev_hit[entry]) begin
        ring_forced[entry] <= 1'b1;
      end
      if (finish_reg && !finish_force_reg && finish_hit[entry]) begin
        ring_fails[entry] <= sum_fails_reg;
      end
      if (finish_reg && finish_we_hi_reg && finish_hit[entry]) begin
        ring_ones[entry]  <= ones_hi;
        ring_zeros[entry] <= zeros_hi;
      end
      if (finish_reg && finish_we_lo_reg && finish_prev_hit[entry]) begin
        ring_ones[entry]  <= sum_ones_lo_reg;
        ring_zeros[entry] <= sum_zeros_lo_reg;
      end
      if (break_now && last_hit[entry]) begin
        ring_end[entry] <= 1'b1;
      end
      if (sc_done && fill_hit[entry]) begin
        ring_seq[entry] <= fill_rec_seq;
        ring_stamp[entry] <= fill_rec_stamp;
        ring_iters[entry] <= fill_rec_cfg[`MGW_CFG_ITERS];
        ring_window[entry] <= fill_rec_cfg[`MGW_CFG_WINDOW];
        ring_weights[entry] <= {
          fill_rec_cfg[`MGW_CFG_W4],
          fill_rec_cfg[`MGW_CFG_W3],
          fill_rec_cfg[`MGW_CFG_W2],
          fill_rec_cfg[`MGW_CFG_W1]
        };
        ring_thresholds[entry] <= {
          fill_rec_cfg[`MGW_CFG_T4],
          fill_rec_cfg[`MGW_CFG_T3],
          fill_rec_cfg[`MGW_CFG_T2],
          fill_rec_cfg[`MGW_CFG_T1]
        };
        ring_start[entry] <= chain_new_reg;
        ring_end[entry] <= 1'b0;
        ring_forced[entry] <= 1'b0;
        ring_decodes[entry] <= 4'd0;
        ring_fails[entry] <= {CNT_W{1'b0}};
        ring_ones[entry] <= {CORR_W{1'b0}};
        ring_zeros[entry] <= {CORR_W{1'b0}};
      end
    end
  end

  // Wait for the copies
  // Steps come 32 to 48 cycles apart and a copy leaves 48 cycles after its step's go, so two
  // copies can wait at once. They take turns in two entries, each with the block's record.
  reg copy_turn_reg;
  wire [1:0] turn_hit = {copy_turn_reg, !copy_turn_reg};
  reg [1:0] wait_valid_reg;
  reg [BLOCK_W-1:0] wait_block_reg[0:1];
  reg [INDEX_W-1:0] wait_index_reg[0:1];
  reg [WAIT_W-1:0] wait_count_reg[0:1];
  wire [1:0] wait_fire = {
    wait_valid_reg[1] && (wait_count_reg[1] == 1), wait_valid_reg[0] && (wait_count_reg[0] == 1)
  };

  always @(posedge clk) begin : p_wait
    integer turn;
    if (!rst_n) begin
      copy_turn_reg  <= 1'b0;
      wait_valid_reg <= 2'b00;
    end else begin
      if (go) begin
        copy_turn_reg <= !copy_turn_reg;
      end
      for (turn = 0; turn < 2; turn = turn + 1) begin
        if (go && turn_hit[turn]) begin
          wait_valid_reg[turn] <= (position_next >= COPY_BACK);
        end else if (wait_fire[turn]) begin
          wait_valid_reg[turn] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin : p_wait_count
    integer turn;
    for (turn = 0; turn < 2; turn = turn + 1) begin
      if (go && turn_hit[turn]) begin
        wait_block_reg[turn] <= step_next - {1'b0, COPY_BACK};
        wait_index_reg[turn] <= step_index_next - COPY_BACK;
        wait_count_reg[turn] <= COPY_WAIT;
      end else begin
        wait_count_reg[turn] <= wait_count_reg[turn] - 1'b1;
      end
    end
  end

  // Send the copy command
  wire [BLOCK_W-1:0] fire_block = wait_fire[1] ? wait_block_reg[1] : wait_block_reg[0];
  wire [INDEX_W-1:0] fire_index = wait_fire[1] ? wait_index_reg[1] : wait_index_reg[0];
  reg copy_valid_reg;
  reg [BLOCK_W-1:0] copy_block_reg;
  reg [INDEX_W-1:0] copy_index_reg;
  reg [SEQ_W-1:0] copy_seq_reg;
  reg [STAMP_W-1:0] copy_stamp_reg;
  reg [3:0] copy_decodes_reg;
  reg copy_start_reg;
  reg copy_end_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_valid_reg <= 1'b0;
    end else begin
      copy_valid_reg <= |wait_fire;
    end
  end

  always @(posedge clk) begin
    if (|wait_fire) begin
      copy_block_reg   <= fire_block;
      copy_index_reg   <= fire_index;
      copy_seq_reg     <= ring_seq[fire_index];
      copy_stamp_reg   <= ring_stamp[fire_index];
      copy_decodes_reg <= ring_decodes[fire_index];
      copy_start_reg   <= ring_start[fire_index];
      copy_end_reg     <= ring_end[fire_index];
    end
  end

  assign copy_valid       = copy_valid_reg;
  assign copy_block       = copy_block_reg;
  assign copy_seq         = copy_seq_reg;
  assign copy_stamp       = copy_stamp_reg;
  assign copy_decodes     = copy_decodes_reg;
  assign copy_chain_start = copy_start_reg;
  assign copy_chain_end   = copy_end_reg;

  // Send the status 7 cycles after the command
  // The fails are those of pair j's and pair j+1's last decode runs. Pair j of a chain start
  // never runs and keeps the zero of its record, and pair j+1 of a chain end is another block's.
  reg [STATUS_PIPE-1:0] status_pipe_reg;
  reg status_valid_reg;
  reg [CNT_W-1:0] status_fails_reg;
  reg status_forced_reg;
  reg [CORR_W-1:0] status_ones_reg;
  reg [CORR_W-1:0] status_zeros_reg;
  wire [INDEX_W-1:0] copy_index = copy_index_reg;
  wire [INDEX_W-1:0] next_index = copy_index + 1'b1;
  wire [CNT_W-1:0] next_fails = ring_end[copy_index] ? {CNT_W{1'b0}} : ring_fails[next_index];

  always @(posedge clk) begin
    if (!rst_n) begin
      status_pipe_reg  <= {STATUS_PIPE{1'b0}};
      status_valid_reg <= 1'b0;
    end else begin
      status_pipe_reg  <= {status_pipe_reg[STATUS_PIPE-2:0], copy_valid_reg};
      status_valid_reg <= status_pipe_reg[STATUS_PIPE-1];
    end
  end

  always @(posedge clk) begin
    if (status_pipe_reg[STATUS_PIPE-1]) begin
      status_fails_reg  <= ring_fails[copy_index] + next_fails;
      status_forced_reg <= ring_forced[copy_index];
      status_ones_reg   <= ring_ones[copy_index];
      status_zeros_reg  <= ring_zeros[copy_index];
    end
  end

  assign copy_status_valid = status_valid_reg;
  assign copy_fails        = status_fails_reg;
  assign copy_forced       = status_forced_reg;
  assign corr_valid        = status_valid_reg;
  assign corr_ones         = status_ones_reg;
  assign corr_zeros        = status_zeros_reg;

endmodule
