// Ingress unit testbench

`include "mgw_defs.vh"

module tb_ingress;

  parameter HARD = 0;

  localparam integer IN_W = `MGW_IN_W(HARD);
  localparam integer CH_W = `MGW_CH_W(HARD);
  localparam integer LLRS = `MGW_LLR_PER_BEAT;
  localparam integer BEAT_W = LLRS * IN_W;
  localparam integer STRIPE_W = `MGW_STRIPES * `MGW_N * CH_W;
  localparam integer BEATS = `MGW_BEATS_IN;
  localparam integer G = `MGW_IDLE_MAX;
  localparam integer G6 = `MGW_IDLE_MAX_6;
  localparam integer SLOTS = 64;
  localparam integer TILE_W = `MGW_TILE * `MGW_TILE * CH_W;
  localparam integer ROW_W = `MGW_TILE * CH_W;

  // Generate clock, reset and time base
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [`MGW_STAMP_W-1:0] time_now;
  integer cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) time_now <= 0;
    else time_now <= time_now + 1'b1;
  end

  // Drive the stream
  reg s_tvalid = 1'b0;
  reg [BEAT_W-1:0] s_tdata = 0;
  reg s_tuser = 1'b0;
  reg s_tlast = 1'b0;
  wire s_tready;

  // Model the register file commit
  reg [`MGW_CFG_W-1:0] shadow_cfg;
  reg [`MGW_CFG_W-1:0] active_cfg;
  reg pending;
  reg commit_req = 1'b0;
  reg [`MGW_CFG_W-1:0] shadow_write;
  reg shadow_write_en = 1'b0;
  wire [`MGW_CFG_W-1:0] cfg_next = pending ? shadow_cfg : active_cfg;
  wire cfg_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_cfg <= 0;
      active_cfg <= 0;
      pending <= 1'b0;
    end else begin
      if (cfg_take) begin
        active_cfg <= shadow_cfg;
        pending <= 1'b0;
      end
      if (commit_req) pending <= 1'b1;
      if (shadow_write_en) shadow_cfg <= shadow_write;
    end
  end

  // Drive the frames leaving the decoder
  reg dec_drop = 1'b0;
  reg frame_out = 1'b0;

  // Model the allocator
  reg [1:0] fill_ptr;
  reg [3:0] occupied;
  reg fill_free_reg;
  reg [3:0] release_req = 4'b0;
  wire fill_start;
  wire fill_abort;
  reg [1:0] ptr_n;
  reg [3:0] occ_n;

  always @* begin
    ptr_n = fill_ptr;
    occ_n = occupied & ~release_req;
    if (fill_abort) begin
      ptr_n = fill_ptr - 1'b1;
      occ_n[ptr_n] = 1'b0;
    end
    if (fill_start) begin
      occ_n[ptr_n] = 1'b1;
      ptr_n = ptr_n + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_ptr <= 0;
      occupied <= 0;
      fill_free_reg <= 1'b1;
    end else begin
      fill_ptr <= ptr_n;
      occupied <= occ_n;
      fill_free_reg <= !occ_n[ptr_n];
    end
  end

  // Connect the design
  wire ch_wr_valid;
  wire [1:0] ch_wr_set;
  wire [3:0] ch_wr_stripe;
  wire [STRIPE_W-1:0] ch_wr_data;
  wire fill_done;
  wire [1:0] fill_rec_set;
  wire [15:0] fill_rec_seq;
  wire [11:0] fill_rec_stamp;
  wire [`MGW_CFG_W-1:0] fill_rec_cfg;
  wire ev_frame_in;
  wire ev_drop_sof;
  wire [1:0] ev_framing_err;
  wire ch_wr_stair;
  wire ch_wr_half;
  wire sc_done;
  wire [3:0] fill_rec_block;
  wire chain_break;
  wire ev_chain_break;
  reg eg_drop = 1'b0;
  reg flush_end = 1'b0;

  mgw_ingress #(
      .HARD(HARD)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_llr_tvalid(s_tvalid),
      .s_axis_llr_tready(s_tready),
      .s_axis_llr_tdata (s_tdata),
      .s_axis_llr_tuser (s_tuser),
      .s_axis_llr_tlast (s_tlast),
      .time_now         (time_now),
      .cfg_next         (cfg_next),
      .cfg_take         (cfg_take),
      .fill_set         (fill_ptr),
      .fill_free        (fill_free_reg),
      .dec_drop         (dec_drop),
      .frame_out        (frame_out),
      .eg_drop          (eg_drop),
      .flush_end        (flush_end),
      .fill_start       (fill_start),
      .fill_abort       (fill_abort),
      .ch_wr_valid      (ch_wr_valid),
      .ch_wr_set        (ch_wr_set),
      .ch_wr_stripe     (ch_wr_stripe),
      .ch_wr_stair      (ch_wr_stair),
      .ch_wr_half       (ch_wr_half),
      .ch_wr_data       (ch_wr_data),
      .fill_done        (fill_done),
      .sc_done          (sc_done),
      .fill_rec_set     (fill_rec_set),
      .fill_rec_seq     (fill_rec_seq),
      .fill_rec_stamp   (fill_rec_stamp),
      .fill_rec_cfg     (fill_rec_cfg),
      .fill_rec_block   (fill_rec_block),
      .chain_break      (chain_break),
      .ev_frame_in      (ev_frame_in),
      .ev_drop_sof      (ev_drop_sof),
      .ev_framing_err   (ev_framing_err),
      .ev_chain_break   (ev_chain_break)
  );

  // Keep the sent frames by sequence number
  reg [BEAT_W-1:0] sent[0:SLOTS-1][0:BEATS-1];
  reg [11:0] sof_stamp[0:SLOTS-1];
  reg [`MGW_CFG_W-1:0] sof_cfg[0:SLOTS-1];
  integer last_cycle[0:SLOTS-1];

  // Model the channel store a bank at a time
  // Word b of every row of a write goes to bank b, at the address of the stripe, so a row left
  // in codeword order puts its tiles in the wrong banks.
  reg [TILE_W-1:0] store[0:3][0:15][0:15];
  integer stripe15_cycle;

  // Count the complete frames that have not left, and the mode of the next commit
  integer held_tb = 0;
  reg cfg_mode = `MGW_MODE_4;
  reg cfg_stair = 1'b0;

  // Count events
  integer n_done = 0;
  integer n_drop = 0;
  integer n_err = 0;
  integer n_take = 0;
  integer err_cycle = -1;
  integer done_seq_log[$];
  integer done_set_log[$];
  integer errors = 0;

  // Count start-of-frame beats independently of the design
  integer sof_count = 0;
  integer sof_cycle = 0;
  integer cur_seq = -1;
  integer cur_beat = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      sof_count = 0;
      cur_seq   = -1;
    end else if (s_tvalid && s_tready) begin
      if (s_tuser) begin
        cur_seq = sof_count % SLOTS;
        sof_stamp[cur_seq] = time_now;
        sof_cfg[cur_seq] = cfg_next;
        sof_count = sof_count + 1;
        sof_cycle = cycle;
        cur_beat = 0;
      end
      if (cur_seq >= 0 && cur_beat < BEATS) begin
        sent[cur_seq][cur_beat] = s_tdata;
        if (s_tlast) last_cycle[cur_seq] = cycle;
        cur_beat = cur_beat + 1;
      end
    end
  end

  // Record stripe writes and events
  // A request names the set and stripe two cycles ahead of the RAM write, and the rows follow in
  // the next cycle alone. A write whose frame aborts in the cycle of its request or the next is
  // counted apart.
  integer wr_bank, wr_row;
  integer abort_cycle = -10;
  reg [1:0] abort_set;
  integer n_writes = 0;
  integer n_stray = 0;
  reg wr_pending = 1'b0;
  reg [1:0] wr_set;
  reg [3:0] wr_stripe;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_pending = 1'b0;
    end else begin
      if (fill_abort) begin
        abort_cycle = cycle;
        abort_set   = fill_ptr - 1'b1;
      end
      if (wr_pending) begin
        for (wr_bank = 0; wr_bank < `MGW_BANKS; wr_bank = wr_bank + 1) begin
          for (wr_row = 0; wr_row < `MGW_TILE; wr_row = wr_row + 1) begin
            store[wr_set][wr_bank][wr_stripe][wr_row*ROW_W+:ROW_W] =
                ch_wr_data[(wr_row*`MGW_BANKS+wr_bank)*ROW_W+:ROW_W];
          end
        end
        if (wr_stripe == 15) stripe15_cycle = cycle + 1;
        if (abort_cycle >= cycle - 1 && abort_set == wr_set) n_stray = n_stray + 1;
      end
      wr_pending = ch_wr_valid;
      if (ch_wr_valid) begin
        wr_set = ch_wr_set;
        wr_stripe = ch_wr_stripe;
        n_writes = n_writes + 1;
        if (!occupied[ch_wr_set]) begin
          $error("stripe %0d written to set %0d, which is not occupied", ch_wr_stripe, ch_wr_set);
          errors = errors + 1;
        end
      end
      if (ev_drop_sof) n_drop = n_drop + 1;
      if (ev_framing_err != 2'd0) begin
        n_err = n_err + ev_framing_err;
        err_cycle = cycle;
      end
      if (cfg_take) n_take = n_take + 1;
      if (fill_done) begin
        held_tb = held_tb + 1;
        check_frame();
      end
    end
  end

  // Keep the three most significant one bits
  function automatic [7:0] kept_scale(input [7:0] s);
    integer i, ones;
    begin
      kept_scale = 0;
      ones = 0;
      for (i = 7; i >= 0; i = i - 1) begin
        if (s[i] && ones < 3) begin
          kept_scale[i] = 1'b1;
          ones = ones + 1;
        end
      end
    end
  endfunction

  // Compute a stored value with a multiply
  function automatic [CH_W-1:0] expected_ch(input [IN_W-1:0] x, input [7:0] scale);
    integer v, a, m;
    begin
      if (HARD) begin
        expected_ch = x;
      end else begin
        v = $signed(x);
        a = (v < 0) ? -v : v;
        m = (a * kept_scale(scale) + 8) / 16;
        if (m > 7) m = 7;
        expected_ch = {x[IN_W-1], m[2:0]};
      end
    end
  endfunction

  // Compare a completed frame with what was sent
  task automatic check_frame;
    integer seq, s, r, c, k, i, bad;
    reg [7:0] scale;
    reg [IN_W-1:0] x;
    reg [CH_W-1:0] got, exp;
    begin
      seq   = fill_rec_seq % SLOTS;
      bad   = 0;
      scale = sof_cfg[seq][`MGW_CFG_SCALE];
      if (fill_rec_stamp !== sof_stamp[seq]) begin
        $error("frame %0d stamp %0d, expected %0d", fill_rec_seq, fill_rec_stamp, sof_stamp[seq]);
        bad = bad + 1;
      end
      if (fill_rec_cfg !== sof_cfg[seq]) begin
        $error("frame %0d configuration differs from the one at its start", fill_rec_seq);
        bad = bad + 1;
      end
      if (cycle - last_cycle[seq] != `MGW_FILL_LAT - 1) begin
        $error("frame %0d fill_done %0d cycles after beat 127", fill_rec_seq,
               cycle - last_cycle[seq]);
        bad = bad + 1;
      end
      if (cycle + 1 != stripe15_cycle) begin
        $error("frame %0d fill_done not a cycle before the RAM write of stripe 15", fill_rec_seq);
        bad = bad + 1;
      end
      for (s = 0; s < 16; s = s + 1) begin
        for (r = 0; r < 16; r = r + 1) begin
          k = 8 * s + r / 2;
          for (c = 0; c < 256; c = c + 1) begin
            i   = (r % 2) * 256 + c;
            x   = sent[seq][k][i*IN_W+:IN_W];
            exp = expected_ch(x, scale);
            got = store[fill_rec_set][(c/16+s)%16][s][(r*16+c%16)*CH_W+:CH_W];
            if (got !== exp && bad < 8) begin
              $error("frame %0d row %0d col %0d: x=%0d scale=%02h got %h expected %h",
                     fill_rec_seq, 16 * s + r, c, $signed(x), scale, got, exp);
              bad = bad + 1;
            end
          end
        end
      end
      errors = errors + bad;
      n_done = n_done + 1;
      done_seq_log.push_back(fill_rec_seq);
      done_set_log.push_back(fill_rec_set);
      if (bad) $display("[%0d] frame %0d in set %0d differs", cycle, fill_rec_seq, fill_rec_set);
      else
        $display(
            "[%0d] frame %0d complete in set %0d, scale %02h",
            cycle,
            fill_rec_seq,
            fill_rec_set,
            scale
        );
    end
  endtask

  // Present one queued beat or idle cycle a clock, with the leave pulses of that cycle
  reg [BEAT_W+4:0] beat_q[$];
  reg leave_out_next = 1'b0;
  reg leave_drop_next = 1'b0;

  always @(posedge clk) begin
    if (beat_q.size() != 0) begin
      {frame_out, dec_drop, s_tvalid, s_tuser, s_tlast, s_tdata} <= beat_q.pop_front();
    end else begin
      frame_out <= 1'b0;
      dec_drop  <= 1'b0;
      s_tvalid  <= 1'b0;
      s_tuser   <= 1'b0;
      s_tlast   <= 1'b0;
    end
  end

  // Queue a beat, starting a new burst between clock edges
  // A leave requested with leave_at_next_beat falls in the cycle of the beat.
  task automatic put_beat(input [BEAT_W-1:0] data, input sof, input last);
    begin
      if (beat_q.size() == 0) @(negedge clk);
      beat_q.push_back({leave_out_next, leave_drop_next, 1'b1, sof, last, data});
      leave_out_next  = 1'b0;
      leave_drop_next = 1'b0;
    end
  endtask

  task automatic gap(input integer n);
    repeat (n) beat_q.push_back({(BEAT_W + 5) {1'b0}});
  endtask

  // Queue an idle cycle in which frames leave the decoder
  task automatic put_leave(input out, input drop);
    begin
      if (beat_q.size() == 0) @(negedge clk);
      beat_q.push_back({out, drop, 3'b000, {BEAT_W{1'b0}}});
      held_tb = held_tb - out - drop;
    end
  endtask

  // Let frames leave in the cycle of the next queued beat
  task automatic leave_at_next_beat(input out, input drop);
    begin
      leave_out_next = out;
      leave_drop_next = drop;
      held_tb = held_tb - out - drop;
    end
  endtask

  // Wait until every queued beat has been presented
  task automatic flush;
    begin
      while (beat_q.size() != 0) @(negedge clk);
      @(negedge clk);
    end
  endtask

  task automatic idle(input integer n);
    repeat (n) @(posedge clk);
  endtask

  // Draw a random beat with extreme values mixed in
  function automatic [BEAT_W-1:0] random_beat;
    integer i;
    reg [IN_W-1:0] x;
    begin
      for (i = 0; i < LLRS; i = i + 1) begin
        x = $urandom;
        if (!HARD && ($urandom % 8 == 0)) x = 6'b100000;
        random_beat[i*IN_W+:IN_W] = x;
      end
    end
  endfunction

  // Send a frame one idle cycle over the allowance and check the cycle of its abort
  task automatic send_overrun(input integer allowance);
    integer start;
    begin
      send_frame(BEATS, BEATS - 1, allowance + 1);
      flush();
      start = sof_cycle;
      if (err_cycle != start + BEATS - 1 + allowance) begin
        $error("over-long frame aborted in cycle %0d, expected %0d", err_cycle,
               start + BEATS - 1 + allowance);
        errors = errors + 1;
      end
    end
  endtask

  // Send n beats with tlast on beat last_at and gaps idle cycles inside
  task automatic send_frame(input integer n, input integer last_at, input integer gaps);
    integer b, left;
    begin
      left = gaps;
      for (b = 0; b < n; b = b + 1) begin
        put_beat(random_beat(), b == 0, b == last_at);
        if (b < n - 1 && left > 0 && ($urandom % 4 == 0 || (n - 2 - b) < left)) begin
          gap(1);
          left = left - 1;
          if (left > 0 && $urandom % 2) begin
            gap(1);
            left = left - 1;
          end
        end
      end
    end
  endtask

  // Free every set, as egress launches would
  task automatic release_sets;
    begin
      flush();
      idle(4);
      release_req <= 4'hF;
      @(posedge clk);
      release_req <= 4'h0;
    end
  endtask

  // Free every set and send out every complete frame, two a cycle
  task automatic release_all;
    begin
      release_sets();
      while (held_tb > 0) put_leave(1'b1, held_tb > 1);
      flush();
    end
  endtask

  // Commit a new configuration in the mode of cfg_mode
  task automatic commit_cfg(input [7:0] scale);
    reg [`MGW_CFG_W-1:0] cfg;
    begin
      flush();
      cfg = {$urandom, $urandom, $urandom};
      cfg[`MGW_CFG_SCALE] = scale;
      cfg[`MGW_CFG_MODE] = cfg_mode;
      cfg[`MGW_CFG_STAIR] = cfg_stair;
      shadow_write <= cfg;
      shadow_write_en <= 1'b1;
      commit_req <= 1'b1;
      @(posedge clk);
      shadow_write_en <= 1'b0;
      commit_req <= 1'b0;
    end
  endtask

  // Compare the event counts
  task automatic expect_counts(input string name, input integer done, input integer drop,
                               input integer err);
    begin
      flush();
      idle(6);
      if (n_done != done || n_drop != drop || n_err != err) begin
        $error("%s: done %0d drop %0d framing %0d, expected %0d %0d %0d", name, n_done, n_drop,
               n_err, done, drop, err);
        errors = errors + 1;
      end else if (dut.held != held_tb) begin
        $error("%s: %0d frames held, expected %0d", name, dut.held, held_tb);
        errors = errors + 1;
      end else begin
        $display("[%0d] %s: done %0d drop %0d framing %0d as expected", cycle, name, n_done,
                 n_drop, n_err);
      end
    end
  endtask

  integer d0, e0, t0, k, set0, seq0, p0, w0, s0;
  reg [7:0] scales[0:15];

  initial begin
    scales[0]  = 8'h10;
    scales[1]  = 8'h13;
    scales[2]  = 8'h1C;
    scales[3]  = 8'hE0;
    scales[4]  = 8'h07;
    scales[5]  = 8'h01;
    scales[6]  = 8'h00;
    scales[7]  = 8'hFF;
    scales[8]  = 8'h2A;
    scales[9]  = 8'h38;

    // Scales whose product reaches the saturation limit exactly
    scales[10] = 8'h08;
    scales[11] = 8'h05;
    scales[12] = 8'h06;
    scales[13] = 8'h0C;
    scales[14] = 8'h18;
    scales[15] = 8'h28;

    // Check ready through reset
    $display("tb_ingress HARD=%0d", HARD);
    repeat (4) @(posedge clk);
    if (s_tready !== 1'b0) begin
      $error("tready high in reset");
      errors = errors + 1;
    end
    rst_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (s_tready !== 1'b1) begin
      $error("tready low after reset");
      errors = errors + 1;
    end

    // Scale back-to-back frames, one scale each
    $display("[%0d] scaling", cycle);
    for (k = 0; k < 16; k = k + 1) begin
      commit_cfg(scales[k]);
      send_frame(BEATS, BEATS - 1, 0);
      if (k % 3 == 2) release_all();
    end
    release_all();
    expect_counts("scaling", 16, 0, 0);
    if (n_take != 16) begin
      $error("cfg_take pulsed %0d times for 16 frames", n_take);
      errors = errors + 1;
    end

    // Stretch frames by G and G+1 idle cycles
    $display("[%0d] gaps of G", cycle);
    send_frame(BEATS, BEATS - 1, G);
    flush();
    if (last_cycle[(sof_count-1)%SLOTS] - sof_cycle != BEATS - 1 + G) begin
      $error("frame spans %0d cycles, expected %0d", last_cycle[(sof_count-1)%SLOTS] - sof_cycle,
             BEATS - 1 + G);
      errors = errors + 1;
    end
    release_all();
    send_frame(BEATS, BEATS - 1, G);
    release_all();
    expect_counts("gaps of G", 18, 0, 0);

    $display("[%0d] gaps of G+1", cycle);
    send_overrun(G);
    expect_counts("gaps of G+1", 18, 0, 1);
    send_frame(BEATS, BEATS - 1, 3);
    release_all();
    expect_counts("frame after an abort", 19, 0, 1);

    // Break the framing
    $display("[%0d] early tlast", cycle);
    send_frame(57, 56, 0);
    expect_counts("early tlast", 19, 0, 2);

    $display("[%0d] missing tlast", cycle);
    send_frame(BEATS, -1, 0);
    expect_counts("missing tlast", 19, 0, 3);

    $display("[%0d] beats outside a frame", cycle);
    for (k = 0; k < 20; k = k + 1) put_beat(random_beat(), 1'b0, k == 19);
    expect_counts("beats outside a frame", 19, 0, 3);

    $display("[%0d] one-beat frame", cycle);
    put_beat(random_beat(), 1'b1, 1'b1);
    expect_counts("one-beat frame", 19, 0, 4);

    $display("[%0d] start with tlast inside a frame", cycle);
    send_frame(32, -1, 0);
    put_beat(random_beat(), 1'b1, 1'b1);
    expect_counts("start with tlast inside a frame", 19, 0, 6);
    if (fill_ptr != (done_set_log[$] + 1) % 4 || occupied != 4'b0000) begin
      $error("sets not released after aborts: pointer %0d occupied %b", fill_ptr, occupied);
      errors = errors + 1;
    end

    // Cut a frame with a new start of frame
    $display("[%0d] early start of frame", cycle);
    set0 = fill_ptr;
    seq0 = sof_count;
    send_frame(56, -1, 2);
    send_frame(BEATS, BEATS - 1, 0);
    expect_counts("early start of frame", 20, 0, 7);
    if (done_seq_log[$] != seq0 + 1 || done_set_log[$] != set0) begin
      $error("early start: frame %0d in set %0d, expected %0d in set %0d", done_seq_log[$],
             done_set_log[$], seq0 + 1, set0);
      errors = errors + 1;
    end
    if (fill_ptr != (set0 + 1) % 4 || occupied != (4'b1 << set0)) begin
      $error("early start: pointer %0d occupied %b", fill_ptr, occupied);
      errors = errors + 1;
    end
    release_all();

    // Fill every set and drop the next frame
    $display("[%0d] drop at start of frame", cycle);
    for (k = 0; k < 4; k = k + 1) send_frame(BEATS, BEATS - 1, 0);
    expect_counts("four sets filled", 24, 0, 7);
    d0 = n_take;
    commit_cfg(8'h30);
    seq0 = sof_count;
    send_frame(BEATS, BEATS - 1, 0);
    expect_counts("fifth frame dropped", 24, 1, 7);
    if (n_take != d0 + 1 || pending) begin
      $error("dropped frame did not take the pending configuration");
      errors = errors + 1;
    end
    flush();
    release_req <= 4'b0001 << fill_ptr;
    @(posedge clk);
    release_req <= 4'b0;
    @(posedge clk);
    send_frame(BEATS, BEATS - 1, 0);
    expect_counts("frame after a drop", 25, 1, 7);
    if (done_seq_log[$] != seq0 + 1 || n_take != d0 + 2 || sof_cfg[(seq0+1)%SLOTS][`MGW_CFG_SCALE] != 8'h30) begin
      $error("frame after a drop: sequence %0d, expected %0d", done_seq_log[$], seq0 + 1);
      errors = errors + 1;
    end
    release_all();

    // Mix random gaps between and inside frames
    $display("[%0d] random gaps", cycle);
    e0 = n_done;
    for (k = 0; k < 6; k = k + 1) begin
      gap($urandom % 5);
      send_frame(BEATS, BEATS - 1, $urandom % (G + 1));
      release_all();
    end
    expect_counts("random gaps", e0 + 6, 1, 7);

    // Reset in mid-frame
    $display("[%0d] reset in mid-frame", cycle);
    send_frame(40, -1, 0);
    flush();
    rst_n <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (s_tready !== 1'b0) begin
      $error("tready high in reset");
      errors = errors + 1;
    end
    held_tb = 0;
    rst_n <= 1'b1;
    @(posedge clk);
    for (k = 40; k < BEATS; k = k + 1) put_beat(random_beat(), 1'b0, k == BEATS - 1);
    send_frame(BEATS, BEATS - 1, 0);
    expect_counts("reset in mid-frame", e0 + 7, 1, 7);
    if (done_set_log[$] != 0) begin
      $error("first frame after reset went to set %0d", done_set_log[$]);
      errors = errors + 1;
    end

    // Abort a frame one to four cycles after the last beat of a stripe
    // The write of stripe 1 is cancelled only by an abort in the next cycle. A later abort lets
    // it land in the aborted frame's own set, and the next frame in that set is checked whole.
    for (k = 1; k <= 4; k = k + 1) begin
      $display("[%0d] abort in cycle %0d after a stripe", cycle, k);
      d0   = n_done;
      e0   = n_err;
      w0   = n_writes;
      s0   = n_stray;
      set0 = fill_ptr;
      for (t0 = 0; t0 < 16; t0 = t0 + 1) put_beat(random_beat(), t0 == 0, 1'b0);
      gap(k - 1);
      put_beat(random_beat(), 1'b0, 1'b1);
      expect_counts("abort after a stripe", d0, 1, e0 + 1);
      if (n_writes - w0 != ((k == 1) ? 1 : 2) || n_stray - s0 != ((k == 2 || k == 3) ? 1 : 0)) begin
        $error("abort %0d cycles after a stripe: %0d writes, %0d after the abort", k,
               n_writes - w0, n_stray - s0);
        errors = errors + 1;
      end
      send_frame(BEATS, BEATS - 1, 0);
      expect_counts("frame after an abort", d0 + 1, 1, e0 + 1);
      if (done_set_log[$] != set0) begin
        $error("frame after an abort in set %0d, expected %0d", done_set_log[$], set0);
        errors = errors + 1;
      end
      release_all();
    end

    // Abort the next frame while the last stripe of a complete one is in the scaler
    $display("[%0d] abort behind a complete frame", cycle);
    release_all();
    d0 = n_done;
    e0 = n_err;
    send_frame(BEATS, BEATS - 1, 0);
    send_frame(2, 1, 0);
    expect_counts("early tlast behind a complete frame", d0 + 1, 1, e0 + 1);
    release_all();
    send_frame(BEATS, BEATS - 1, 0);
    send_frame(1, -1, 0);
    send_frame(BEATS, BEATS - 1, 0);
    expect_counts("start of frame behind a complete frame", d0 + 3, 1, e0 + 2);
    if (done_set_log[$] != (done_set_log[$-1] + 1) % 4) begin
      $error("cut frame's set not reused: sets %0d then %0d", done_set_log[$-1], done_set_log[$]);
      errors = errors + 1;
    end
    release_all();

    // Drop starts of frame of the other mode while a frame is held
    $display("[%0d] mode drop while held", cycle);
    d0 = n_done;
    e0 = n_err;
    p0 = n_drop;
    cfg_mode = `MGW_MODE_4;
    commit_cfg(8'h10);
    send_frame(BEATS, BEATS - 1, 0);
    expect_counts("four-iteration frame held", d0 + 1, p0, e0);
    cfg_mode = `MGW_MODE_6;
    commit_cfg(8'h20);
    t0 = n_take;
    send_frame(BEATS, BEATS - 1, 0);
    send_frame(BEATS, -1, 0);
    put_beat(random_beat(), 1'b1, 1'b1);
    expect_counts("mode drop while held", d0 + 1, p0 + 3, e0);
    if (n_take != t0 + 3 || pending) begin
      $error("mode drops took %0d configurations, pending %b", n_take - t0, pending);
      errors = errors + 1;
    end

    // Take the next start of frame in the cycle after the last frame leaves
    $display("[%0d] accept after the last frame leaves", cycle);
    release_sets();
    put_leave(1'b1, 1'b0);
    send_frame(BEATS, BEATS - 1, 0);
    expect_counts("accept after the last frame leaves", d0 + 2, p0 + 3, e0);
    if (fill_rec_cfg[`MGW_CFG_MODE] !== `MGW_MODE_6) begin
      $error("frame after the drain not in the six-iteration mode");
      errors = errors + 1;
    end

    // Drop a start of frame in the cycle the last frame leaves, then take the next
    $display("[%0d] drop in the cycle the last frame leaves", cycle);
    release_sets();
    cfg_mode = `MGW_MODE_4;
    commit_cfg(8'h30);
    leave_at_next_beat(1'b0, 1'b1);
    send_frame(BEATS, BEATS - 1, 0);
    expect_counts("drop in the cycle of a decode-start drop", d0 + 2, p0 + 4, e0);
    send_frame(BEATS, BEATS - 1, 0);
    expect_counts("four-iteration frame after the drain", d0 + 3, p0 + 4, e0);
    release_sets();
    cfg_mode = `MGW_MODE_6;
    commit_cfg(8'h18);
    leave_at_next_beat(1'b1, 1'b0);
    send_frame(BEATS, BEATS - 1, 0);
    expect_counts("drop in the cycle of the last output beat", d0 + 3, p0 + 5, e0);

    // Let two frames leave in one cycle
    $display("[%0d] two frames leave in one cycle", cycle);
    cfg_mode = `MGW_MODE_4;
    commit_cfg(8'h10);
    for (k = 0; k < 3; k = k + 1) send_frame(BEATS, BEATS - 1, 0);
    expect_counts("three four-iteration frames held", d0 + 6, p0 + 5, e0);
    release_sets();
    cfg_mode = `MGW_MODE_6;
    commit_cfg(8'h10);
    put_leave(1'b1, 1'b0);
    send_frame(BEATS, BEATS - 1, 0);
    expect_counts("drop with two of three frames left", d0 + 6, p0 + 6, e0);
    put_leave(1'b1, 1'b1);
    send_frame(BEATS, BEATS - 1, 0);
    expect_counts("accept after two frames leave together", d0 + 7, p0 + 6, e0);
    release_all();

    // Cut a frame with a start of frame of the other mode
    $display("[%0d] cut by the other mode", cycle);
    cfg_mode = `MGW_MODE_4;
    commit_cfg(8'h10);
    send_frame(40, -1, 0);
    cfg_mode = `MGW_MODE_6;
    commit_cfg(8'h14);
    send_frame(BEATS, BEATS - 1, 0);
    expect_counts("cut by the other mode", d0 + 7, p0 + 7, e0 + 1);
    if (occupied != 4'b0000) begin
      $error("cut frame's set not freed: occupied %b", occupied);
      errors = errors + 1;
    end
    send_frame(BEATS, BEATS - 1, 0);
    expect_counts("six-iteration frame after the cut", d0 + 8, p0 + 7, e0 + 1);

    // Stretch six-iteration frames by G and G+1 idle cycles
    $display("[%0d] six-iteration gaps of G", cycle);
    release_sets();
    send_frame(BEATS, BEATS - 1, G6);
    flush();
    if (last_cycle[(sof_count-1)%SLOTS] - sof_cycle != BEATS - 1 + G6) begin
      $error("frame spans %0d cycles, expected %0d", last_cycle[(sof_count-1)%SLOTS] - sof_cycle,
             BEATS - 1 + G6);
      errors = errors + 1;
    end
    expect_counts("six-iteration gaps of G", d0 + 9, p0 + 7, e0 + 1);
    release_all();
    $display("[%0d] six-iteration gaps of G+1", cycle);
    send_overrun(G6);
    expect_counts("six-iteration gaps of G+1", d0 + 9, p0 + 7, e0 + 2);

    // Keep the four-iteration allowance after the mode changes back
    $display("[%0d] four-iteration gaps of G+1 after a mode change", cycle);
    cfg_mode = `MGW_MODE_4;
    commit_cfg(8'h10);
    send_overrun(G);
    expect_counts("four-iteration gaps of G+1", d0 + 9, p0 + 7, e0 + 3);

    // Drop a six-iteration frame that finds no set free
    $display("[%0d] six-iteration drop with every set busy", cycle);
    cfg_mode = `MGW_MODE_6;
    commit_cfg(8'h10);
    for (k = 0; k < 5; k = k + 1) send_frame(BEATS, BEATS - 1, $urandom % (G6 + 1));
    expect_counts("six-iteration drop with every set busy", d0 + 13, p0 + 8, e0 + 3);
    release_all();
    expect_counts("six-iteration frames left", d0 + 13, p0 + 8, e0 + 3);

    if (errors != 0) $fatal(1, "tb_ingress: %0d errors", errors);
    $display("PASS tb_ingress");
    $finish;
  end

endmodule
