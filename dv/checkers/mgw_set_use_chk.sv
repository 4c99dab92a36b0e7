// Frame set use checker

`include "mgw_defs.vh"

module mgw_set_use_chk #(
    parameter int HARD = 0
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [        `MGW_STAMP_W-1:0] time_now,
    input logic                            fill_done,
    input logic [          `MGW_SET_W-1:0] fill_rec_set,
    input logic [        `MGW_STAMP_W-1:0] fill_rec_stamp,
    input logic [          `MGW_CFG_W-1:0] fill_rec_cfg,
    input logic                            dec_start,
    input logic [          `MGW_SET_W-1:0] dec_start_set,
    input logic                            dec_drop,
    input logic [`MGW_SETS*`MGW_BANKS-1:0] ch_ram_en,
    input logic [`MGW_SETS*`MGW_BANKS-1:0] st_ram_en,
    input logic [        `MGW_STRIPES-1:0] eng_out_ok,
    input logic [        `MGW_STRIPES-1:0] eng_out_changed,
    input logic                            status_valid,
    input logic [                     3:0] status_halves,
    input logic                            eng_out_valid,
    input logic [          `MGW_TAG_W-1:0] eng_out_tag,
    input logic                            done_valid,
    input logic [          `MGW_SET_W-1:0] done_set,
    input logic                            eg_rd_valid,
    input logic [          `MGW_SET_W-1:0] eg_rd_set,
    input logic [                     3:0] eg_rd_stripe,
    input logic                            eg_rd_stair,
    input logic                            eg_launch,
    input logic [          `MGW_SET_W-1:0] eg_launch_set,
    input logic                            eg_drain,
    input logic [          `MGW_SET_W-1:0] eg_drain_set
);

  localparam int SETS = `MGW_SETS;
  localparam int SET_W = `MGW_SET_W;
  localparam int WRITE_LAT = `MGW_FB_WR_LAT;
  localparam int REQ_LEAD = `MGW_FB_REQ_LEAD;

  // Follow product frames only
  // Staircase blocks use the frame store group by group with no allocator, and the frame store
  // checker holds them to the one-user rule.
  wire product_read = eg_rd_valid && !eg_rd_stair;
  wire product_write = eng_out_valid && !eng_out_tag[`MGW_TAG_STAIR];
  wire product_fill = fill_done && !fill_rec_cfg[`MGW_CFG_STAIR];

  // Take each egress read of stripe 0 to its RAM access
  logic [REQ_LEAD:1] first_read_reg;
  logic [SET_W-1:0] first_set_reg[1:REQ_LEAD];
  logic first_read;
  logic [SET_W-1:0] first_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_read_reg <= '0;
    end else begin
      first_read_reg[1] <= product_read && eg_rd_stripe == 4'd0;
      for (int stage = 2; stage <= REQ_LEAD; stage++)
      first_read_reg[stage] <= first_read_reg[stage-1];
    end
    first_set_reg[1] <= eg_rd_set;
    for (int stage = 2; stage <= REQ_LEAD; stage++) first_set_reg[stage] <= first_set_reg[stage-1];
  end

  assign first_read = first_read_reg[REQ_LEAD];
  assign first_set  = first_set_reg[REQ_LEAD];

  // Sets that egress reads, from the RAM read of stripe 0 or the launch to the read of stripe 15
  // Egress may read stripe 0 a few cycles before it launches the frame.
  logic [SETS-1:0] reading_reg;
  logic [SETS-1:0] reading_now;

  always_comb begin
    reading_now = reading_reg;
    if (eg_launch) reading_now[eg_launch_set] = 1'b1;
    if (first_read) reading_now[first_set] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading_reg <= '0;
    end else begin
      reading_reg <= reading_now;
      if (eg_drain) reading_reg[eg_drain_set] <= 1'b0;
    end
  end

  // Take each finished record to its decode end, two cycles after it
  logic [1:0] record_valid_reg;
  logic [SET_W-1:0] record_set_reg[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid_reg <= '0;
    end else begin
      record_valid_reg <= {record_valid_reg[0], done_valid};
    end
    record_set_reg[0] <= done_set;
    record_set_reg[1] <= record_set_reg[0];
  end

  // Sets whose decode has ended and that egress has not launched yet
  // The last write of a frame lands before its decode end in both modes, whether the frame
  // runs all its halves or stops early.
  logic [SETS-1:0] decoded_reg;
  logic [SETS-1:0] decoded_now;

  always_comb begin
    decoded_now = decoded_reg;
    if (record_valid_reg[1]) decoded_now[record_set_reg[1]] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoded_reg <= '0;
    end else begin
      if (record_valid_reg[1]) decoded_reg[record_set_reg[1]] <= 1'b1;
      if (eg_launch) decoded_reg[eg_launch_set] <= 1'b0;
    end
  end

  // Follow each decoded stripe down the write path
  logic [WRITE_LAT:0] write_valid_reg;
  logic [SET_W-1:0] write_set_reg[WRITE_LAT+1];
  logic write_clash;
  logic write_late;

  always_comb begin
    write_valid_reg[0] = product_write;
    write_set_reg[0] = eng_out_tag[`MGW_TAG_SET];
    write_clash = 1'b0;
    write_late = 1'b0;
    for (int stage = 0; stage <= WRITE_LAT; stage++) begin
      if (write_valid_reg[stage] && reading_now[write_set_reg[stage]]) write_clash = 1'b1;
      if (write_valid_reg[stage] && decoded_now[write_set_reg[stage]]) write_late = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg[WRITE_LAT:1] <= '0;
    end else begin
      for (int stage = 1; stage <= WRITE_LAT; stage++) begin
        write_valid_reg[stage] <= write_valid_reg[stage-1];
        write_set_reg[stage]   <= write_set_reg[stage-1];
      end
    end
  end

  // Follow each channel frame with the scheduler's tracking model
  localparam int AGE_W = 9;
  localparam int BANKS = `MGW_BANKS;
  localparam int HALF_CYCLES = 2 * `MGW_SLOT;
  localparam int CFG_W = `MGW_CFG_W;
  localparam int WEIGHT_W = `MGW_WEIGHT_W;

  logic chan_now;
  logic slot_start;
  logic [1:0] live;
  logic [1:0][AGE_W-1:0] age;
  logic [1:0][SET_W-1:0] chan_set;
  /* verilator lint_off UNUSEDSIGNAL */
  logic pend;
  logic pend_next;
  logic [SET_W-1:0] pend_set;
  logic pend_mode;
  logic [`MGW_STAMP_W-1:0] pend_age;
  logic pend_ready;
  logic [5:0] wait_count;
  logic [1:0] chan_mode;
  logic [1:0] ending;
  /* verilator lint_on UNUSEDSIGNAL */

  mgw_sched_track u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_now      (time_now),
      .fill_done     (product_fill),
      .fill_rec_set  (fill_rec_set),
      .fill_rec_stamp(fill_rec_stamp),
      .fill_rec_mode (fill_rec_cfg[`MGW_CFG_MODE]),
      .dec_start     (dec_start),
      .dec_start_set (dec_start_set),
      .dec_drop      (dec_drop),
      .chan_now      (chan_now),
      .slot_start    (slot_start),
      .pend          (pend),
      .pend_next     (pend_next),
      .pend_set      (pend_set),
      .pend_mode     (pend_mode),
      .pend_age      (pend_age),
      .pend_ready    (pend_ready),
      .wait_count    (wait_count),
      .live          (live),
      .age           (age),
      .chan_set      (chan_set),
      .chan_mode     (chan_mode),
      .ending        (ending)
  );

  // Keep the configuration of the pending frame
  logic [CFG_W-1:0] pend_cfg_reg;

  logic [CFG_W-1:0] next_cfg_reg;

  always_ff @(posedge clk) begin
    if (product_fill && pend && !dec_start && !dec_drop) next_cfg_reg <= fill_rec_cfg;
    else if (product_fill) pend_cfg_reg <= fill_rec_cfg;
    else if ((dec_start || dec_drop) && pend_next) pend_cfg_reg <= next_cfg_reg;
  end

  // Weight test of the early stop after half h, soft build only
  // Half h uses weight w_j with j = floor((h - 1) / 2) + 1, and every weight up to w_N must be at
  // least w_j.
  function automatic bit weights_hold(logic [CFG_W-1:0] cfg, int half);
    logic [WEIGHT_W-1:0] weight[1:6];
    int iters;
    int current;
    if (HARD != 0) return 1'b1;
    weight[1] = cfg[`MGW_CFG_W1];
    weight[2] = cfg[`MGW_CFG_W2];
    weight[3] = cfg[`MGW_CFG_W3];
    weight[4] = cfg[`MGW_CFG_W4];
    weight[5] = cfg[`MGW_CFG_W5];
    weight[6] = cfg[`MGW_CFG_W6];
    iters = int'(cfg[`MGW_CFG_ITERS]);
    current = (half - 1) / 2 + 1;
    for (int later = current + 1; later <= iters; later++) begin
      if (weight[later] < weight[current]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Predict the halves each channel frame runs from the lane results
  // A frame runs 2N halves unless every codeword of half h and h - 1 succeeded, none of half h
  // changed and the weights allow it, for some h from 1 to 2N - 2. The stop is known when the
  // results of stripe 15 of half h return, before the first read of half h + 1.
  logic [CFG_W-1:0] chan_cfg_reg[2];
  int run_halves[2];
  logic [1:0] half_ok_reg;
  logic [1:0] half_changed_reg;
  logic [1:0] last_ok_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_halves[0] <= 0;
      run_halves[1] <= 0;
    end else begin
      if (product_write) begin
        logic chan;
        int half;
        int iters;
        bit ok_now;
        bit changed_now;
        logic [CFG_W-1:0] cfg;
        chan = eng_out_tag[`MGW_TAG_CHAN];
        half = int'(eng_out_tag[`MGW_TAG_HALF]);
        cfg = chan_cfg_reg[chan];
        iters = int'(cfg[`MGW_CFG_ITERS]);
        ok_now = &eng_out_ok;
        changed_now = |eng_out_changed;
        if (eng_out_tag[`MGW_TAG_STRIPE] != 4'd0) begin
          ok_now = ok_now && half_ok_reg[chan];
          changed_now = changed_now || half_changed_reg[chan];
        end
        half_ok_reg[chan] <= ok_now;
        half_changed_reg[chan] <= changed_now;
        if (eng_out_tag[`MGW_TAG_STRIPE] == 4'd15) begin
          last_ok_reg[chan] <= ok_now;
          if (cfg[`MGW_CFG_ES] && half >= 1 && half <= 2 * iters - 2 && ok_now &&
              last_ok_reg[chan] && !changed_now && weights_hold(
                  cfg, half
              ))
            run_halves[chan] <= half + 1;
        end
      end
      for (int chan = 0; chan < 2; chan++) begin
        if (dec_start && chan_now == chan) begin
          chan_cfg_reg[chan] <= pend_cfg_reg;
          run_halves[chan]   <= 2 * int'(pend_cfg_reg[`MGW_CFG_ITERS]);
        end
      end
    end
  end

  // Look for RAM enables of each channel frame's set by half
  logic [1:0] skip_access;
  logic [1:0] run_read_missing;

  always_comb begin
    for (int chan = 0; chan < 2; chan++) begin
      int half;
      int phase;
      logic [BANKS-1:0] ch_en;
      logic [BANKS-1:0] st_en;
      half = int'(age[chan]) / HALF_CYCLES;
      phase = int'(age[chan]) % HALF_CYCLES;
      ch_en = ch_ram_en[chan_set[chan]*BANKS+:BANKS];
      st_en = st_ram_en[chan_set[chan]*BANKS+:BANKS];
      skip_access[chan] = live[chan] && !ending[chan] && half >= run_halves[chan] &&
          (ch_en != '0 || st_en != '0);
      run_read_missing[chan] = live[chan] && !ending[chan] && half < run_halves[chan] &&
          phase < `MGW_STRIPES && ch_en != '1;
    end
  end

  // No RAM of a set is enabled in a half that its frame skips
  a_no_access_skipped :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> skip_access == 2'b00)
  else $error("frame-store RAM of a frame's set enabled in a half the frame skips");

  // Every read cycle of a half that runs reads all 16 channel banks of the set
  a_run_reads :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> run_read_missing == 2'b00)
  else $error("channel RAMs of a frame's set not all read in a half that runs");

  // The status counts the halves predicted from the lane results
  a_status_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && status_valid && ending[chan_now] |-> int'(status_halves) == run_halves[chan_now])
  else $error("status halves differ from the halves predicted from the lane results");

  // Never write a set that egress is reading
  a_no_write_under_egress :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !write_clash)
  else $error("decode writes a set that egress is reading");

  a_no_write_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !write_late)
  else $error("decode writes a set after its decode end");

  a_launch_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && eg_launch |-> decoded_now[eg_launch_set])
  else $error("launch of a set whose decode has not ended");

  a_read_decoded :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && first_read |-> decoded_now[first_set])
  else $error("egress reads stripe 0 of a set whose decode has not ended");

  a_launch_after_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && eg_launch |-> !(product_write && eng_out_tag[`MGW_TAG_SET] == eg_launch_set))
  else $error("launch of a set that decode still writes");

endmodule

bind mgw_top mgw_set_use_chk #(
    .HARD(HARD)
) u_set_use_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .time_now       (time_now),
    .fill_done      (fill_done),
    .fill_rec_set   (fill_rec_set),
    .fill_rec_stamp (fill_rec_stamp),
    .fill_rec_cfg   (fill_rec_cfg),
    .dec_start      (dec_start),
    .dec_start_set  (dec_start_set),
    .dec_drop       (dec_drop),
    .ch_ram_en      (u_fbuf.ch_ram_en),
    .st_ram_en      (u_fbuf.st_ram_en),
    .eng_out_ok     (eng_out_ok),
    .eng_out_changed(eng_out_changed),
    .status_valid   (status_valid),
    .status_halves  (status_halves),
    .eng_out_valid  (eng_out_valid),
    .eng_out_tag    (eng_out_tag),
    .done_valid     (done_valid),
    .done_set       (done_set),
    .eg_rd_valid    (eg_rd_valid),
    .eg_rd_set      (eg_rd_set),
    .eg_rd_stripe   (eg_rd_stripe),
    .eg_rd_stair    (eg_rd_stair),
    .eg_launch      (eg_launch),
    .eg_launch_set  (eg_launch_set),
    .eg_drain       (eg_drain),
    .eg_drain_set   (eg_drain_set)
);
