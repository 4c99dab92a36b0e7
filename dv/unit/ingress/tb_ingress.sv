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
  reg sets_busy = 1'b0;
  wire flush_end;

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
      .fill_free        (fill_free_reg && !sets_busy),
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
  integer n_blocks_checked = 0;
  integer block_check_pending = 0;
  integer block_check_seq = 0;
  integer block_check_number = 0;
  integer sc_done_cycle = -1000;
  reg wr_pending = 1'b0;
  reg [1:0] wr_set;
  reg [3:0] wr_stripe;
  reg wr_stair;
  reg wr_half;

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
            if (!wr_stair || wr_bank / 8 == wr_half)
              store[wr_set][wr_bank][wr_stripe][wr_row*ROW_W+:ROW_W] =
                  ch_wr_data[(wr_row*`MGW_BANKS+wr_bank)*ROW_W+:ROW_W];
          end
        end
        if (!wr_stair && wr_stripe == 15) stripe15_cycle = cycle + 1;
        if (abort_cycle >= cycle - 1 && abort_set == wr_set) n_stray = n_stray + 1;
      end
      wr_pending = ch_wr_valid;
      if (ch_wr_valid) begin
        wr_set = ch_wr_set;
        wr_stripe = ch_wr_stripe;
        wr_stair = ch_wr_stair;
        wr_half = ch_wr_half;
        n_writes = n_writes + 1;
        if (!ch_wr_stair && !occupied[ch_wr_set]) begin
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
        if (fill_rec_cfg[`MGW_CFG_STAIR]) begin
          $error("fill_done for staircase block %0d", fill_rec_seq);
          errors = errors + 1;
        end
        check_frame();
      end
      if (sc_done) held_tb = held_tb + 1;
      if (ev_frame_in && block_check_pending) begin
        block_check_pending = 0;
        check_block();
      end
    end
  end

  // Follow the staircase chain as the specification defines it
  // The model sees the same handshakes as the design and predicts, for every cycle, the dropped
  // starts of frame, the framing errors, the break cycle X and the end of the flush F, which it
  // also drives as the scheduler would.
  reg sc_on = 1'b0;
  integer m_chain = 0;
  integer m_flush = 0;
  integer m_open = 0;
  integer m_beat = 0;
  integer m_t0 = 0;
  integer m_last_start = -1000;
  integer m_block = 0;
  integer m_x = -1000;
  integer m_f = -1000;
  integer m_te = 0;
  integer m_tlast = -1000;
  integer m_tlast_seq = 0;
  integer m_breaks = 0;
  integer m_starts = 0;
  integer m_blocks = 0;
  integer m_block_of[0:SLOTS-1];
  integer m_sofs = 0;
  integer m_open_seq = 0;

  assign flush_end = sc_on && (cycle == m_f - 1);

  always @(posedge clk) begin : sc_model
    integer hs, sof, drop_now, err_now, cut_break, brk, start_now, seq;
    if (!rst_n) begin
      m_chain = 0;
      m_flush = 0;
      m_open = 0;
      m_block = 0;
      m_x = -1000;
      m_f = -1000;
      m_last_start = -1000;
      m_tlast = -1000;
      m_sofs = 0;
    end else if (sc_on) begin
      hs = s_tvalid && s_tready;
      sof = hs && s_tuser;
      drop_now = 0;
      err_now = 0;
      brk = 0;
      cut_break = 0;
      start_now = 0;
      seq = m_sofs % SLOTS;
      if (sof) m_sofs = m_sofs + 1;
      if (m_flush && cycle >= m_f) m_flush = 0;

      // Check the break pulse of the last cycle X and the completion of the last block
      if (chain_break !== (cycle == m_x + 1) || ev_chain_break !== chain_break) begin
        $error("chain_break %b in cycle %0d, last break at %0d", chain_break, cycle, m_x);
        errors = errors + 1;
      end
      if (sc_done !== (cycle == m_tlast + 1)) begin
        $error("sc_done %b in cycle %0d, last block complete in %0d", sc_done, cycle, m_tlast);
        errors = errors + 1;
      end
      if (sc_done) begin
        if (fill_rec_seq % SLOTS != m_tlast_seq || fill_rec_block != m_block_of[m_tlast_seq]) begin
          $error("sc_done for sequence %0d block %0d, expected %0d block %0d", fill_rec_seq,
                 fill_rec_block, m_tlast_seq, m_block_of[m_tlast_seq]);
          errors = errors + 1;
        end
        block_check_pending = 1;
        block_check_seq = fill_rec_seq % SLOTS;
        block_check_number = fill_rec_block;
        sc_done_cycle = cycle;
      end

      // Follow the block in progress
      if (m_open) begin
        if (sof) begin
          err_now = err_now + 1;
          m_open = 0;
          cut_break = m_chain;
        end else if (hs) begin
          if (s_tlast != (m_beat == 31) || (m_beat != 31 && cycle == m_t0 + 39)) begin
            err_now = err_now + 1;
            m_open = 0;
            brk = m_chain;
          end else if (m_beat == 31) begin
            m_open = 0;
            m_tlast = cycle;
            m_tlast_seq = m_open_seq;
            m_te = cycle + 5;
            m_blocks = m_blocks + 1;
            m_chain = 1;
          end else begin
            m_beat = m_beat + 1;
          end
        end else if (cycle == m_t0 + 39) begin
          err_now = err_now + 1;
          m_open = 0;
          brk = m_chain;
        end
      end

      // Take or drop the start of frame
      if (sof) begin
        if (m_flush || cut_break) begin
          drop_now = 1;
        end else begin
          start_now = 1;
          m_starts = m_starts + 1;
          m_block_of[seq] = m_block;
          m_block = (m_block + 1) % 16;
          m_last_start = cycle;
          if (s_tlast) begin
            err_now = err_now + 1;
            brk = m_chain;
          end else begin
            m_open = 1;
            m_beat = 1;
            m_t0 = cycle;
            m_open_seq = seq;
          end
        end
      end

      // Time out the chain
      if (m_chain && !start_now && cycle == m_last_start + 40) brk = 1;

      // Break and schedule the flush
      if (brk || cut_break) begin
        m_breaks = m_breaks + 1;
        m_chain = 0;
        m_flush = 1;
        m_x = cycle;
        m_f = ((m_te + 32 > cycle + 5) ? m_te + 32 : cycle + 5) + 160;
        $display("[%0d] chain breaks, flush ends in cycle %0d", cycle, m_f);
      end

      // Compare the events of the cycle
      if (ev_drop_sof !== (drop_now != 0) || ev_framing_err !== 2'(err_now)) begin
        $error("cycle %0d: drop %b framing %0d, expected %0d %0d", cycle, ev_drop_sof,
               ev_framing_err, drop_now, err_now);
        errors = errors + 1;
      end
      if (fill_start || fill_abort) begin
        $error("allocator handshake in cycle %0d of the staircase mode", cycle);
        errors = errors + 1;
      end
    end
  end

  // Compare a stored block with what was sent, tile (r, c) in bank 8h + (r + c) mod 8 at 8s + r
  task automatic check_block;
    integer seq, row, col, bank, address, k, i, bad, set, half, slot;
    reg [7:0] scale;
    reg [IN_W-1:0] x;
    reg [CH_W-1:0] got, exp;
    begin
      seq   = block_check_seq;
      set   = (block_check_number / 2) % 4;
      half  = block_check_number % 2;
      slot  = (block_check_number / 8) % 2;
      scale = sof_cfg[seq][`MGW_CFG_SCALE];
      bad   = 0;
      if (cycle != sc_done_cycle + 3) begin
        $error("block %0d counted %0d cycles after sc_done", block_check_number,
               cycle - sc_done_cycle);
        bad = bad + 1;
      end
      for (row = 0; row < 128; row = row + 1) begin
        for (col = 0; col < 128; col = col + 1) begin
          k = row / 4;
          i = (row % 4) * 128 + col;
          x = sent[seq][k][i*IN_W+:IN_W];
          exp = expected_ch(x, scale);
          bank = 8 * half + (row / 16 + col / 16) % 8;
          address = 8 * slot + row / 16;
          got = store[set][bank][address][((row%16)*16+col%16)*CH_W+:CH_W];
          if (got !== exp && bad < 8) begin
            $error("block %0d (sequence %0d) row %0d col %0d: got %h expected %h",
                   block_check_number, seq, row, col, got, exp);
            bad = bad + 1;
          end
        end
      end
      errors = errors + bad;
      n_blocks_checked = n_blocks_checked + 1;
      if (bad == 0)
        $display(
            "[%0d] block %0d (sequence %0d) stored in set %0d half %0d slot %0d",
            cycle,
            block_check_number,
            seq,
            set,
            half,
            slot
        );
    end
  endtask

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

  // Wait for a negedge in the given cycle
  task automatic wait_cycle(input integer c);
    begin
      while (cycle < c) @(negedge clk);
    end
  endtask

  // Present a start-of-frame beat in the given cycle, with the queue empty before it
  task automatic sof_in_cycle(input integer c, input last);
    begin
      flush();
      wait_cycle(c - 2);
      put_beat(random_beat(), 1'b1, last);
    end
  endtask

  // Wait for the chain to break and its flush to end, then a few cycles
  task automatic wait_flush;
    begin
      flush();
      while (m_chain || m_open) @(negedge clk);
      wait_cycle(m_f + 2);
    end
  endtask

  // Let one block leave by its last beat and another by an egress drop in the same cycle
  task automatic two_blocks_leave;
    begin
      flush();
      @(negedge clk);
      beat_q.push_back({1'b1, 1'b0, 3'b000, {BEAT_W{1'b0}}});
      @(negedge clk);
      eg_drop = 1'b1;
      @(negedge clk);
      eg_drop = 1'b0;
      held_tb = held_tb - 2;
    end
  endtask

  // Let every held block leave, alternately by an egress drop and by its last beat
  task automatic release_blocks;
    begin
      while (held_tb > 0) block_leaves(held_tb % 2);
    end
  endtask

  // Commit a new scale while the queued beats go on
  task automatic commit_now(input [7:0] scale);
    reg [`MGW_CFG_W-1:0] cfg;
    begin
      @(negedge clk);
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

  // Let one staircase block leave, by its last output beat or by an egress drop
  task automatic block_leaves(input by_drop);
    begin
      flush();
      @(negedge clk);
      if (by_drop) begin
        eg_drop = 1'b1;
        @(negedge clk);
        eg_drop = 1'b0;
        held_tb = held_tb - 1;
      end else begin
        put_leave(1'b1, 1'b0);
        flush();
      end
    end
  endtask

  // Pulse the datapath reset
  task automatic reset_design;
    begin
      flush();
      rst_n <= 1'b0;
      @(posedge clk);
      @(posedge clk);
      held_tb = 0;
      rst_n <= 1'b1;
      @(posedge clk);
    end
  endtask

  // Compare the staircase model's counts
  task automatic expect_chain(input string name, input integer blocks, input integer breaks,
                              input integer checked);
    begin
      flush();
      idle(6);
      if (m_blocks != blocks || m_breaks != breaks || n_blocks_checked != checked) begin
        $error(
            "%s: %0d blocks complete, %0d breaks, %0d stored blocks checked, expected %0d %0d %0d",
            name, m_blocks, m_breaks, n_blocks_checked, blocks, breaks, checked);
        errors = errors + 1;
      end else begin
        $display("[%0d] %s: %0d blocks, %0d breaks as expected", cycle, name, blocks, breaks);
      end
    end
  endtask

  integer d0, e0, t0, k, set0, seq0, p0, w0, s0, b0, r0, c0;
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

    // Staircase mode from a datapath reset
    $display("[%0d] staircase: back-to-back blocks", cycle);
    release_all();
    reset_design();
    cfg_mode  = `MGW_MODE_4;
    cfg_stair = 1'b1;
    commit_cfg(8'h13);
    m_sofs = sof_count;
    sc_on = 1'b1;
    sets_busy = 1'b1;
    b0 = m_blocks;
    r0 = m_breaks;
    c0 = n_blocks_checked;
    for (k = 0; k < 20; k = k + 1) send_frame(32, 31, 0);
    expect_chain("twenty blocks back to back", b0 + 20, r0, c0 + 20);
    wait_flush();
    expect_chain("timeout after the last block", b0 + 20, r0 + 1, c0 + 20);
    release_blocks();

    // Start blocks at the period and one cycle past it
    $display("[%0d] staircase: block starts 40 and 41 cycles apart", cycle);
    commit_cfg(8'h0C);
    send_frame(32, 31, 0);
    gap(8);
    send_frame(32, 31, 8);
    send_frame(32, 31, 3);
    gap(5);
    send_frame(32, 31, 0);
    gap(9);
    send_frame(32, 31, 0);
    expect_chain("starts at the period", b0 + 24, r0 + 2, c0 + 24);
    wait_flush();
    release_blocks();

    // Drop a start of frame in F - 1 and take the one in F
    $display("[%0d] staircase: start of frame at the end of the flush", cycle);
    send_frame(32, 31, 2);
    send_frame(32, 31, 0);
    expect_chain("two blocks before a flush", b0 + 26, r0 + 2, c0 + 26);
    while (m_chain) @(negedge clk);
    k = m_f;
    sof_in_cycle(k - 1, 1'b0);
    send_frame(32, 31, 0);
    expect_chain("start of frame in F", b0 + 27, r0 + 3, c0 + 27);
    wait_flush();
    release_blocks();

    // Break by an overrun, early and missing tlast, a cut and a one-beat block
    $display("[%0d] staircase: overrun after a complete block", cycle);
    send_frame(32, 31, 0);
    send_frame(32, 31, 9);
    expect_chain("overrun", b0 + 28, r0 + 5, c0 + 28);
    wait_flush();
    release_blocks();
    $display("[%0d] staircase: early and missing tlast", cycle);
    send_frame(32, 31, 4);
    send_frame(20, 12, 0);
    wait_flush();
    send_frame(32, 31, 0);
    send_frame(32, 31, 0);
    send_frame(32, -1, 0);
    expect_chain("early and missing tlast", b0 + 31, r0 + 7, c0 + 31);
    wait_flush();
    release_blocks();
    $display("[%0d] staircase: cut of a block with and without a chain", cycle);
    send_frame(17, -1, 0);
    send_frame(32, 31, 0);
    send_frame(9, -1, 0);
    send_frame(32, 31, 0);
    expect_chain("cuts", b0 + 32, r0 + 8, c0 + 32);
    wait_flush();
    release_blocks();
    $display("[%0d] staircase: one-beat blocks with and without a chain", cycle);
    put_beat(random_beat(), 1'b1, 1'b1);
    send_frame(32, 31, 1);
    put_beat(random_beat(), 1'b1, 1'b1);
    send_frame(32, 31, 0);
    expect_chain("one-beat blocks", b0 + 33, r0 + 9, c0 + 33);
    wait_flush();
    expect_chain("flush after a one-beat block", b0 + 33, r0 + 9, c0 + 33);
    release_blocks();

    // Random gaps within the allowance, with commits in the chain
    $display("[%0d] staircase: random gaps", cycle);
    for (k = 0; k < 12; k = k + 1) begin
      while (beat_q.size() > 8) @(negedge clk);
      if (k % 4 == 3) commit_now(scales[k]);
      send_frame(32, 31, $urandom % 9);
    end
    wait_flush();
    expect_chain("random gaps", b0 + 45, r0 + 10, c0 + 45);

    // Hold the blocks and drop starts of frame of the other modes
    $display("[%0d] staircase: mode rule with blocks held", cycle);
    sc_on = 1'b0;
    sets_busy = 1'b0;
    p0 = n_drop;
    d0 = n_done;
    if (dut.held != held_tb || held_tb == 0) begin
      $error("%0d blocks held, expected %0d", dut.held, held_tb);
      errors = errors + 1;
    end
    cfg_stair = 1'b0;
    cfg_mode  = `MGW_MODE_6;
    commit_cfg(8'h10);
    send_frame(BEATS, BEATS - 1, 0);
    cfg_mode = `MGW_MODE_4;
    commit_cfg(8'h10);
    send_frame(BEATS, BEATS - 1, 0);
    expect_counts("product frames dropped behind blocks", d0, p0 + 2, n_err);
    two_blocks_leave();
    expect_counts("two blocks leave in one cycle", d0, p0 + 2, n_err);
    while (held_tb > 1) block_leaves(held_tb % 2);
    send_frame(BEATS, BEATS - 1, 0);
    expect_counts("dropped behind the last block", d0, p0 + 3, n_err);
    block_leaves(1'b1);
    release_sets();
    send_frame(BEATS, BEATS - 1, 0);
    expect_counts("product frame after the last block left", d0 + 1, p0 + 3, n_err);
    cfg_stair = 1'b1;
    commit_cfg(8'h10);
    send_frame(32, 31, 0);
    expect_counts("block dropped behind a product frame", d0 + 1, p0 + 4, n_err);
    release_all();
    m_sofs = sof_count;
    sc_on = 1'b1;
    sets_busy = 1'b1;
    send_frame(32, 31, 0);
    send_frame(32, 31, 0);
    expect_chain("blocks after the product frame", b0 + 47, r0 + 10, c0 + 47);
    wait_flush();
    release_blocks();

    // Reset in mid-chain, numbering from 0 again
    $display("[%0d] staircase: reset in mid-chain", cycle);
    send_frame(32, 31, 0);
    send_frame(20, -1, 0);
    flush();
    reset_design();
    commit_cfg(8'h28);
    m_sofs = sof_count;
    for (k = 0; k < 3; k = k + 1) send_frame(32, 31, 2);
    expect_chain("blocks after reset", b0 + 51, r0 + 11, c0 + 51);
    if (fill_rec_block != 2) begin
      $error("third block after reset has number %0d", fill_rec_block);
      errors = errors + 1;
    end
    wait_flush();
    expect_chain("flush after reset", b0 + 51, r0 + 12, c0 + 51);
    sc_on = 1'b0;
    sets_busy = 1'b0;

    if (errors != 0) $fatal(1, "tb_ingress: %0d errors", errors);
    $display("PASS tb_ingress");
    $finish;
  end

endmodule
