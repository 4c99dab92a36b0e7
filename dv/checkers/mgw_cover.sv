// Test plan cover points

`include "mgw_defs.vh"

// Top level: stalls, drops, early stop and reset edges
module mgw_top_cover (
    input logic                   clk,
    input logic                   rst_n,
    input logic [  `MGW_SETS-1:0] st_busy,
    input logic                   info_tvalid,
    input logic                   info_tready,
    input logic                   info_tlast,
    input logic                   ev_drop_decode,
    input logic                   done_valid,
    input logic                   done_early,
    input logic [            3:0] done_halves,
    input logic                   llr_sof,
    input logic                   enc_sof,
    input logic [            1:0] ev_enc_framing_err,
    input logic                   fill_done,
    input logic [ `MGW_SET_W-1:0] fill_rec_set,
    input logic [`MGW_ITER_W-1:0] fill_rec_iters,
    input logic                   fill_rec_mode,
    input logic                   dec_start,
    input logic [ `MGW_SET_W-1:0] dec_start_set,
    input logic                   dec_drop,
    input logic [ `MGW_SET_W-1:0] dec_drop_set,
    input logic                   mode_drop
);

  logic rst_n_last = 1'b0;
  logic rst_n_before = 1'b0;

  always_ff @(posedge clk) begin
    rst_n_last   <= rst_n;
    rst_n_before <= rst_n_last;
  end

  // Mark the first cycle in which the streams are open again
  logic first_open;
  assign first_open = rst_n && rst_n_last && !rst_n_before;

  logic stopped;
  assign stopped = rst_n && done_valid && done_early;

  sets_full_stall :
  cover property (@(posedge clk) rst_n && &st_busy && info_tvalid && !info_tready);

  drop_decode :
  cover property (@(posedge clk) rst_n && ev_drop_decode);

  // Stop after half h leaves h + 1 halves run
  early_stop_half_1 :
  cover property (@(posedge clk) stopped && done_halves == 4'd2);
  early_stop_half_2 :
  cover property (@(posedge clk) stopped && done_halves == 4'd3);
  early_stop_half_3 :
  cover property (@(posedge clk) stopped && done_halves == 4'd4);
  early_stop_half_4 :
  cover property (@(posedge clk) stopped && done_halves == 4'd5);
  early_stop_half_5 :
  cover property (@(posedge clk) stopped && done_halves == 4'd6);
  early_stop_half_6 :
  cover property (@(posedge clk) stopped && done_halves == 4'd7);
  early_stop_half_7 :
  cover property (@(posedge clk) stopped && done_halves == 4'd8);
  early_stop_half_8 :
  cover property (@(posedge clk) stopped && done_halves == 4'd9);
  early_stop_half_9 :
  cover property (@(posedge clk) stopped && done_halves == 4'd10);
  early_stop_half_10 :
  cover property (@(posedge clk) stopped && done_halves == 4'd11);

  sof_first_cycle_after_reset :
  cover property (@(posedge clk) first_open && llr_sof);

  enc_sof_first_cycle_after_reset :
  cover property (@(posedge clk) first_open && enc_sof);

  enc_double_framing_error :
  cover property (@(posedge clk) rst_n && ev_enc_framing_err == 2'd2);

  // Keep the iteration count and mode of the frame in each set
  logic [`MGW_ITER_W-1:0] set_iters[`MGW_SETS];
  logic set_mode[`MGW_SETS];

  always_ff @(posedge clk) begin
    if (fill_done) begin
      set_iters[fill_rec_set] <= fill_rec_iters;
      set_mode[fill_rec_set]  <= fill_rec_mode;
    end
  end

  logic started_4;
  logic started_6;
  logic [`MGW_ITER_W-1:0] started_iters;
  assign started_4 = rst_n && dec_start && set_mode[dec_start_set] == `MGW_MODE_4;
  assign started_6 = rst_n && dec_start && set_mode[dec_start_set] == `MGW_MODE_6;
  assign started_iters = set_iters[dec_start_set];

  // Start each iteration count in each mode
  iters_1_started_4 :
  cover property (@(posedge clk) started_4 && started_iters == 3'd1);
  iters_2_started_4 :
  cover property (@(posedge clk) started_4 && started_iters == 3'd2);
  iters_3_started_4 :
  cover property (@(posedge clk) started_4 && started_iters == 3'd3);
  iters_4_started_4 :
  cover property (@(posedge clk) started_4 && started_iters == 3'd4);
  iters_1_started_6 :
  cover property (@(posedge clk) started_6 && started_iters == 3'd1);
  iters_2_started_6 :
  cover property (@(posedge clk) started_6 && started_iters == 3'd2);
  iters_3_started_6 :
  cover property (@(posedge clk) started_6 && started_iters == 3'd3);
  iters_4_started_6 :
  cover property (@(posedge clk) started_6 && started_iters == 3'd4);
  iters_5_started_6 :
  cover property (@(posedge clk) started_6 && started_iters == 3'd5);
  iters_6_started_6 :
  cover property (@(posedge clk) started_6 && started_iters == 3'd6);

  drop_decode_mode_6 :
  cover property (@(posedge clk) rst_n && dec_drop && set_mode[dec_drop_set] == `MGW_MODE_6);

  mode_drop_info_stalled :
  cover property (@(posedge clk) rst_n && mode_drop && info_tvalid && !info_tready);

  // Count the beats of each output frame and note any stall in it
  logic [6:0] out_beats;
  logic out_stalled;
  logic out_last;

  assign out_last = info_tvalid && info_tready && info_tlast;

  always_ff @(posedge clk) begin
    if (!rst_n || out_last) begin
      out_beats   <= 7'd0;
      out_stalled <= 1'b0;
    end else begin
      if (info_tvalid && info_tready) out_beats <= out_beats + 7'd1;
      if (info_tvalid && !info_tready) out_stalled <= 1'b1;
    end
  end

  // A staircase block is the only output of 32 beats
  sc_egress_stall :
  cover property (@(posedge clk) rst_n && out_last && out_beats == 7'd31 && out_stalled);

endmodule

// Ingress: framing rules and drops
module mgw_ingress_cover (
    input logic clk,
    input logic rst_n,
    input logic sof_drop,
    input logic sof_cut,
    input logic sof_single,
    input logic data_bad,
    input logic at_last_beat,
    input logic timeout,
    input logic timeout_beat,
    input logic sof_beat,
    input logic sof_open,
    input logic [1:0] sof_mode,
    input logic mode_block,
    input logic [1:0] run_mode,
    input logic abort,
    input logic frame_mode,
    input logic sc_done,
    input logic [`MGW_ITER_W-1:0] block_iters,
    input logic chain_break,
    input logic flush_end
);

  // Run modes as the ingress numbers them
  localparam logic [1:0] RUN_4 = 2'b00;
  localparam logic [1:0] RUN_6 = 2'b01;
  localparam logic [1:0] RUN_STAIR = 2'b10;

  drop_sof :
  cover property (@(posedge clk) rst_n && sof_drop);

  framing_sof_inside_frame :
  cover property (@(posedge clk) rst_n && sof_cut);

  framing_one_beat_frame :
  cover property (@(posedge clk) rst_n && sof_single);

  framing_one_beat_cuts_frame :
  cover property (@(posedge clk) rst_n && sof_cut && sof_single);

  framing_early_tlast :
  cover property (@(posedge clk) rst_n && data_bad && !at_last_beat);

  framing_missing_tlast :
  cover property (@(posedge clk) rst_n && data_bad && at_last_beat);

  framing_idle_exceeded :
  cover property (@(posedge clk) rst_n && timeout);

  framing_idle_exceeded_on_beat :
  cover property (@(posedge clk) rst_n && timeout_beat);

  // Drop for each cause in the six-iteration mode
  drop_sof_mode_6 :
  cover property (@(posedge clk) rst_n && sof_drop && !mode_block && sof_mode == `MGW_MODE_6);

  drop_mode_of_6 :
  cover property (@(posedge clk) rst_n && sof_beat && mode_block && sof_mode == `MGW_MODE_6);

  drop_mode_of_4 :
  cover property (@(posedge clk) rst_n && sof_beat && mode_block && sof_mode == `MGW_MODE_4);

  drop_mode_cuts_frame :
  cover property (@(posedge clk) rst_n && sof_cut && mode_block);

  framing_mode_6 :
  cover property (@(posedge clk) rst_n && abort && frame_mode == `MGW_MODE_6);

  framing_idle_exceeded_mode_6 :
  cover property (@(posedge clk) rst_n && timeout && frame_mode == `MGW_MODE_6);

  // Take a frame in the other mode than the one before it
  mode_change_to_6 :
  cover property (@(posedge clk) rst_n && sof_open && sof_mode == `MGW_MODE_6 &&
      run_mode == `MGW_MODE_4);

  mode_change_to_4 :
  cover property (@(posedge clk) rst_n && sof_open && sof_mode == `MGW_MODE_4 &&
      run_mode == `MGW_MODE_6);

  // Ignore the reset mode until a frame has opened
  logic opened;

  always_ff @(posedge clk) begin
    if (!rst_n) opened <= 1'b0;
    else if (sof_open) opened <= 1'b1;
  end

  sc_mode_change_4_to_stair :
  cover property (@(posedge clk) rst_n && opened && sof_open && sof_mode == RUN_STAIR &&
      run_mode == RUN_4);

  sc_mode_change_stair_to_4 :
  cover property (@(posedge clk) rst_n && opened && sof_open && sof_mode == RUN_4 &&
      run_mode == RUN_STAIR);

  sc_mode_change_6_to_stair :
  cover property (@(posedge clk) rst_n && opened && sof_open && sof_mode == RUN_STAIR &&
      run_mode == RUN_6);

  sc_mode_change_stair_to_6 :
  cover property (@(posedge clk) rst_n && opened && sof_open && sof_mode == RUN_6 &&
      run_mode == RUN_STAIR);

  sc_drop_mode_of_stair :
  cover property (@(posedge clk) rst_n && sof_beat && mode_block && sof_mode == RUN_STAIR);

  sc_drop_mode_behind_stair :
  cover property (@(posedge clk) rst_n && sof_beat && mode_block && run_mode == RUN_STAIR);

  // Keep the abort causes of the break cycle
  logic cut_last;
  logic early_last;
  logic missing_last;
  logic overrun_last;
  logic single_last;
  logic timeout_break;

  always_ff @(posedge clk) begin
    cut_last     <= sof_cut;
    early_last   <= data_bad && !at_last_beat;
    missing_last <= data_bad && at_last_beat;
    overrun_last <= timeout || timeout_beat;
    single_last  <= sof_single;
  end

  assign timeout_break = chain_break &&
      !(cut_last || early_last || missing_last || overrun_last || single_last);

  // Count the completed blocks of the chain, up to two
  logic [1:0] chain_blocks;
  logic [1:0] blocks_at_break;

  assign blocks_at_break = (sc_done && chain_blocks != 2'd2) ? chain_blocks + 2'd1 : chain_blocks;

  always_ff @(posedge clk) begin
    if (!rst_n || chain_break) chain_blocks <= 2'd0;
    else if (sc_done && chain_blocks != 2'd2) chain_blocks <= chain_blocks + 2'd1;
  end

  // Follow the flush from the break pulse to its end pulse
  logic in_flush;
  logic flush_over;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flush   <= 1'b0;
      flush_over <= 1'b0;
    end else begin
      if (chain_break) in_flush <= 1'b1;
      else if (flush_end) in_flush <= 1'b0;
      flush_over <= flush_end;
    end
  end

  sc_break_early_tlast :
  cover property (@(posedge clk) rst_n && chain_break && early_last);

  sc_break_one_beat_block :
  cover property (@(posedge clk) rst_n && chain_break && single_last);

  sc_break_sof_cut :
  cover property (@(posedge clk) rst_n && chain_break && cut_last);

  sc_break_missing_tlast :
  cover property (@(posedge clk) rst_n && chain_break && missing_last);

  sc_break_overrun :
  cover property (@(posedge clk) rst_n && chain_break && overrun_last);

  sc_break_timeout :
  cover property (@(posedge clk) rst_n && timeout_break);

  sc_chain_of_one_block_abort :
  cover property (@(posedge clk) rst_n && chain_break && !timeout_break && blocks_at_break == 2'd1);

  sc_chain_of_one_block_timeout :
  cover property (@(posedge clk) rst_n && timeout_break && blocks_at_break == 2'd1);

  // Take a block of each iteration count behind the first block of its chain
  sc_chain_iters_1 :
  cover property (@(posedge clk) rst_n && sc_done && chain_blocks != 2'd0 && block_iters == 3'd1);
  sc_chain_iters_2 :
  cover property (@(posedge clk) rst_n && sc_done && chain_blocks != 2'd0 && block_iters == 3'd2);
  sc_chain_iters_3 :
  cover property (@(posedge clk) rst_n && sc_done && chain_blocks != 2'd0 && block_iters == 3'd3);
  sc_chain_iters_4 :
  cover property (@(posedge clk) rst_n && sc_done && chain_blocks != 2'd0 && block_iters == 3'd4);

  sc_flush_drop :
  cover property (@(posedge clk) rst_n && in_flush && sof_drop);

  sc_flush_drop_last_cycle :
  cover property (@(posedge clk) rst_n && flush_end && sof_drop);

  sc_chain_at_flush_end :
  cover property (@(posedge clk) rst_n && flush_over && sof_open && sof_mode == RUN_STAIR);

endmodule

// Register file: collisions of one cycle
module mgw_regs_cover (
    input logic        clk,
    input logic        presetn,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        cfg_take,
    input logic        pending,
    input logic        shadow_mode,
    input logic        active_mode,
    input logic        ev_drop,
    input logic        ev_framing,
    input logic        ev_uncorr,
    input logic        ev_sat,
    input logic        ev_enc_framing,
    input logic        ev_chain_break,
    input logic        shadow_stair,
    input logic        active_stair
);

  logic write;
  logic commit;
  logic shadow_write;
  logic ctrl_clamp;
  logic commit_taken;
  logic [5:0] irq_clear;
  logic [5:0] irq_event;

  assign write = presetn && psel && penable && pwrite;
  assign commit = write && paddr == 12'h018 && pstrb[0] && pwdata[0];
  assign shadow_write = write && (paddr == 12'h01C || (paddr >= 12'h008 && paddr <= 12'h014 &&
      paddr[1:0] == 2'd0)) && |pstrb;
  assign commit_taken = presetn && cfg_take && pending;
  assign irq_clear = (write && paddr == 12'h030 && pstrb[0]) ? pwdata[5:0] : 6'd0;
  assign irq_event = {ev_chain_break, ev_enc_framing, ev_sat, ev_uncorr, ev_framing, ev_drop};

  // Flag a byte 0 write of CTRL that the limit of its own mode bit clamps
  // The staircase bit takes the four-iteration limit and also clears the six-iteration bit.
  always_comb begin
    int limit;
    limit = (pwdata[7] && !pwdata[3]) ? 6 : 4;
    ctrl_clamp = write && paddr == 12'h008 && pstrb[0] &&
        (pwdata[2:0] == 3'd0 || int'(pwdata[2:0]) > limit || int'(pwdata[6:4]) > limit ||
         (pwdata[3] && pwdata[7]));
  end

  ctrl_clamp_four_iterations :
  cover property (@(posedge clk) ctrl_clamp && !pwdata[7] && !pwdata[3]);

  ctrl_clamp_six_iterations :
  cover property (@(posedge clk) ctrl_clamp && pwdata[7] && !pwdata[3]);

  ctrl_clamp_staircase :
  cover property (@(posedge clk) ctrl_clamp && pwdata[3]);

  commit_to_staircase :
  cover property (@(posedge clk) commit_taken && shadow_stair && !active_stair);

  commit_from_staircase :
  cover property (@(posedge clk) commit_taken && !shadow_stair && active_stair);

  commit_to_six_iterations :
  cover property (@(posedge clk) commit_taken && shadow_mode && !active_mode);

  commit_to_four_iterations :
  cover property (@(posedge clk) commit_taken && !shadow_mode && active_mode);

  commit_with_sof :
  cover property (@(posedge clk) commit && cfg_take);

  shadow_write_with_commit_sof :
  cover property (@(posedge clk) shadow_write && cfg_take && pending);

  irq_clear_with_drop :
  cover property (@(posedge clk) irq_clear[0] && irq_event[0]);

  irq_clear_with_framing :
  cover property (@(posedge clk) irq_clear[1] && irq_event[1]);

  irq_clear_with_uncorrectable :
  cover property (@(posedge clk) irq_clear[2] && irq_event[2]);

  irq_clear_with_saturation :
  cover property (@(posedge clk) irq_clear[3] && irq_event[3]);

  irq_clear_with_enc_framing :
  cover property (@(posedge clk) irq_clear[4] && irq_event[4]);

  irq_clear_with_chain_break :
  cover property (@(posedge clk) irq_clear[5] && irq_event[5]);

endmodule

// Monitor: snapshot and saturation
module mgw_mon_cover #(
    parameter int COUNTERS = `MGW_COUNTERS,
    parameter int AMOUNT_W = `MGW_CORR_W
) (
    input logic                         clk,
    input logic                         presetn,
    input logic                         snapshot,
    input logic [COUNTERS*AMOUNT_W-1:0] amount_next,
    input logic [COUNTERS*AMOUNT_W-1:0] amount,
    input logic [         COUNTERS-1:0] first_sat,
    input logic [         COUNTERS-1:0] saturated
);

  logic [COUNTERS-1:0] counting;

  always_comb begin
    for (int i = 0; i < COUNTERS; i++) counting[i] = |amount[i*AMOUNT_W+:AMOUNT_W];
  end

  snapshot_with_event :
  cover property (@(posedge clk) presetn && snapshot && |amount_next);

  counter_saturated :
  cover property (@(posedge clk) presetn && |first_sat);

  event_on_saturated_counter :
  cover property (@(posedge clk) presetn && |(counting & saturated));

  fail_iter5_counted :
  cover property (@(posedge clk) presetn && counting[18]);

  fail_iter6_counted :
  cover property (@(posedge clk) presetn && counting[19]);

  veto_iter5_counted :
  cover property (@(posedge clk) presetn && counting[20]);

  veto_iter6_counted :
  cover property (@(posedge clk) presetn && counting[21]);

  chain_breaks_counted :
  cover property (@(posedge clk) presetn && counting[22]);

  drop_egress_counted :
  cover property (@(posedge clk) presetn && counting[23]);

endmodule

// Lane choice: veto window and second attempt
module mgw_sabm_cover #(
    parameter int HARD = 0,
    parameter int N = `MGW_N,
    parameter int BUNDLE_W = 2 * N + 2,
    parameter int BUNDLE_VETO = 2 * N + 1
) (
    input logic                clk,
    input logic                bdd_valid,
    input logic                a_ok,
    input logic [       N-1:0] net_a,
    input logic [       N-1:0] last_hr,
    input logic [BUNDLE_W-1:0] last_bundle,
    input logic                choice_valid,
    input logic                ok
);

  generate
    if (HARD == 0) begin : g_soft
      logic veto_en;
      logic a_marked;
      logic a_ok_last = 1'b0;

      assign veto_en  = last_bundle[BUNDLE_VETO];
      assign a_marked = |(net_a & last_hr);

      always_ff @(posedge clk) if (bdd_valid) a_ok_last <= a_ok;

      veto_in_window :
      cover property (@(posedge clk) bdd_valid && a_ok && a_marked && veto_en);

      veto_out_of_window :
      cover property (@(posedge clk) bdd_valid && a_ok && a_marked && !veto_en);

      attempt_b_chosen :
      cover property (@(posedge clk) choice_valid && ok && !a_ok_last);
    end
  endgenerate

endmodule

// Least-reliable search: equal smallest magnitudes
module mgw_lr_cover #(
    parameter int N = `MGW_N,
    parameter int MAG_W = 6
) (
    input logic               clk,
    input logic               in_valid,
    input logic [N*MAG_W-1:0] in_mag
);

  logic [MAG_W-1:0] smallest;
  int               count;

  always_comb begin
    smallest = '1;
    for (int pos = 0; pos < N; pos++)
    if (in_mag[pos*MAG_W+:MAG_W] < smallest) smallest = in_mag[pos*MAG_W+:MAG_W];
    count = 0;
    for (int pos = 0; pos < N; pos++) count += int'(in_mag[pos*MAG_W+:MAG_W] == smallest);
  end

  least_reliable_tie :
  cover property (@(posedge clk) in_valid && count >= 2);

endmodule

// Staircase scheduler: vetoes by decode and the forced slot
module mgw_sched_stair_cover (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   read_valid,
    input logic [ `MGW_TAG_W-1:0] read_tag,
    input logic                   half_valid,
    input logic [`MGW_ITER_W-1:0] half_iter,
    input logic [ `MGW_CNT_W-1:0] half_vetoes,
    input logic                   copy_status_valid,
    input logic                   copy_forced
);

  logic vetoed;
  assign vetoed = rst_n && half_valid && half_vetoes != '0;

  sc_decode_1_vetoed :
  cover property (@(posedge clk) vetoed && half_iter == 3'd0);
  sc_decode_2_vetoed :
  cover property (@(posedge clk) vetoed && half_iter == 3'd1);
  sc_decode_3_vetoed :
  cover property (@(posedge clk) vetoed && half_iter == 3'd2);
  sc_decode_4_vetoed :
  cover property (@(posedge clk) vetoed && half_iter == 3'd3);

  sc_forced_slot :
  cover property (@(posedge clk) rst_n && read_valid && read_tag[`MGW_TAG_FORCE]);

  sc_forced_block_copied :
  cover property (@(posedge clk) rst_n && copy_status_valid && copy_forced);

endmodule

// Egress: staircase drops at the copy
module mgw_egress_cover (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       copy_valid,
    input logic [`MGW_SC_BLOCK_W-1:0] copy_block,
    input logic                       ev_drop_egress
);

  // Carry the copy pulse to the copy cycle, three cycles on
  logic [2:0] copy_pipe;
  logic [`MGW_SC_STORE_SLOTS-1:0] slot_dropped;
  logic [2:0] slot;

  assign slot = copy_block[2:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_pipe    <= 3'd0;
      slot_dropped <= '0;
    end else begin
      copy_pipe <= {copy_pipe[1:0], copy_valid};
      if (copy_pipe[2]) slot_dropped[slot] <= ev_drop_egress;
    end
  end

  sc_egress_drop :
  cover property (@(posedge clk) rst_n && ev_drop_egress);

  sc_egress_drop_behind_drop :
  cover property (@(posedge clk) rst_n && ev_drop_egress && copy_pipe[2] && slot_dropped[slot]);

endmodule

bind mgw_top mgw_top_cover u_top_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .st_busy           (st_busy),
    .info_tvalid       (m_axis_info_tvalid),
    .info_tready       (m_axis_info_tready),
    .info_tlast        (m_axis_info_tlast),
    .ev_drop_decode    (ev_drop_decode),
    .done_valid        (status_valid),
    .done_early        (status_early),
    .done_halves       (status_halves),
    .llr_sof           (s_axis_llr_tvalid && s_axis_llr_tready && s_axis_llr_tuser[0]),
    .enc_sof           (s_axis_enc_tvalid && s_axis_enc_tready && s_axis_enc_tuser[0]),
    .ev_enc_framing_err(ev_enc_framing_err),
    .fill_done         (fill_done),
    .fill_rec_set      (fill_rec_set),
    .fill_rec_iters    (fill_rec_cfg[`MGW_CFG_ITERS]),
    .fill_rec_mode     (fill_rec_cfg[`MGW_CFG_MODE]),
    .dec_start         (dec_start),
    .dec_start_set     (dec_start_set),
    .dec_drop          (dec_drop),
    .dec_drop_set      (dec_drop_set),
    .mode_drop         (u_ingress.sof_beat && u_ingress.mode_block)
);

bind mgw_ingress mgw_ingress_cover u_ingress_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .sof_drop    (sof_drop),
    .sof_cut     (sof_cut),
    .sof_single  (sof_single),
    .data_bad    (data_bad),
    .at_last_beat(at_last_beat),
    .timeout     (timeout),
    .timeout_beat(timeout_beat),
    .sof_beat    (sof_beat),
    .sof_open    (sof_open),
    .sof_mode    (sof_mode),
    .mode_block  (mode_block),
    .run_mode    (run_mode_reg),
    .abort       (abort),
    .frame_mode  (frame_cfg_reg[`MGW_CFG_MODE]),
    .sc_done     (sc_done),
    .block_iters (fill_rec_cfg[`MGW_CFG_ITERS]),
    .chain_break (chain_break),
    .flush_end   (flush_end)
);

bind mgw_regs mgw_regs_cover u_regs_cover (
    .clk           (clk),
    .presetn       (presetn),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .cfg_take      (cfg_take),
    .pending       (pending_reg),
    .shadow_mode   (shadow_reg[`MGW_CFG_MODE]),
    .active_mode   (active_reg[`MGW_CFG_MODE]),
    .ev_drop       (ev_drop),
    .ev_framing    (ev_framing),
    .ev_uncorr     (ev_uncorr),
    .ev_sat        (ev_sat),
    .ev_enc_framing(ev_enc_framing),
    .ev_chain_break(ev_chain_break),
    .shadow_stair  (shadow_reg[`MGW_CFG_STAIR]),
    .active_stair  (active_reg[`MGW_CFG_STAIR])
);

bind mgw_mon mgw_mon_cover u_mon_cover (
    .clk(clk),
    .presetn(presetn),
    .snapshot(snapshot),
    .amount_next(amount_next),
    .amount(u_counters.amount_reg),
    .first_sat(u_counters.first_sat),
    .saturated({
      u_counters.g_counter[23].sat_reg,
      u_counters.g_counter[22].sat_reg,
      u_counters.g_counter[21].sat_reg,
      u_counters.g_counter[20].sat_reg,
      u_counters.g_counter[19].sat_reg,
      u_counters.g_counter[18].sat_reg,
      u_counters.g_counter[17].sat_reg,
      u_counters.g_counter[16].sat_reg,
      u_counters.g_counter[15].sat_reg,
      u_counters.g_counter[14].sat_reg,
      u_counters.g_counter[13].sat_reg,
      u_counters.g_counter[12].sat_reg,
      u_counters.g_counter[11].sat_reg,
      u_counters.g_counter[10].sat_reg,
      u_counters.g_counter[9].sat_reg,
      u_counters.g_counter[8].sat_reg,
      u_counters.g_counter[7].sat_reg,
      u_counters.g_counter[6].sat_reg,
      u_counters.g_counter[5].sat_reg,
      u_counters.g_counter[4].sat_reg,
      u_counters.g_counter[3].sat_reg,
      u_counters.g_counter[2].sat_reg,
      u_counters.g_counter[1].sat_reg,
      u_counters.g_counter[0].sat_reg
    })
);

bind mgw_sabm mgw_sabm_cover #(
    .HARD       (HARD),
    .BUNDLE_W   (BUNDLE_W),
    .BUNDLE_VETO(BUNDLE_VETO)
) u_sabm_cover (
    .clk         (clk),
    .bdd_valid   (bdd_valid),
    .a_ok        (a_ok),
    .net_a       (net_a),
    .last_hr     (hr_pipe[LAST_PASS_STAGE]),
    .last_bundle (last_bundle),
    .choice_valid(choice_valid_reg),
    .ok          (ok_reg)
);

bind mgw_lr_search mgw_lr_cover #(
    .MAG_W(MAG_W)
) u_lr_cover (
    .clk     (clk),
    .in_valid(in_valid),
    .in_mag  (in_mag)
);


bind mgw_sched_stair mgw_sched_stair_cover u_sched_stair_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .read_valid       (read_valid),
    .read_tag         (read_tag),
    .half_valid       (half_valid),
    .half_iter        (half_iter),
    .half_vetoes      (half_vetoes),
    .copy_status_valid(copy_status_valid),
    .copy_forced      (copy_forced)
);

bind mgw_egress mgw_egress_cover u_egress_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .copy_valid    (copy_valid),
    .copy_block    (copy_block),
    .ev_drop_egress(ev_drop_egress)
);
