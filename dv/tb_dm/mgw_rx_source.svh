// Information source and symbol mapper

typedef byte mgw_rx_bits_t[];

// Symbol pacing
// Symbol pacing: the line rate, a beat in every cycle, two thirds of the line rate spread
// evenly (49 beats in every 120 cycles), and two of every three beats of the line-rate pattern
typedef enum {
  RX_PACE_LINE,
  RX_PACE_FULL,
  RX_PACE_TWO_THIRDS,
  RX_PACE_LINE_TWO_THIRDS
} mgw_rx_pace_e;

// Channel of one group
class mgw_rx_tx_plan;
  int format = RX_FORMAT_8QAM;
  int format_seed = 0;
  int snr_cdb = 2000;
  bit mark = 1;
  bit blocks = 0;
endclass

class mgw_rx_group;
  int           index;
  mgw_rx_bits_t info[];
  mgw_rx_bits_t code[];
  int           unit_bits = RX_FRAME_BITS;
  int           sym[];
  int           labels[];
  mgw_rx_tx_plan plan;
  int           channel_seed;

  // Gather label b of symbol s from bit 6s+b of the three frames or twelve blocks
  function void make_labels();
    labels = new[RX_GROUP_SYMS];
    for (int s = 0; s < RX_GROUP_SYMS; s++) begin
      int label = 0;
      for (int b = 0; b < 6; b++) begin
        int n = 6 * s + b;
        label |= int'(code[n/unit_bits][n%unit_bits] & 1) << b;
      end
      labels[s] = label;
    end
  endfunction

  // Map with the planned table, loaded into the transmit slot
  function void map_symbols();
    mgw_dm_dpi_format(RX_SLOT_TX, plan.format, plan.format_seed);
    sym = new[RX_GROUP_SYMS];
    for (int s = 0; s < RX_GROUP_SYMS; s++)
      sym[s] = mgw_dm_dpi_channel(RX_SLOT_TX, labels[s], plan.snr_cdb, channel_seed, s);
  endfunction

  function bit [4095:0] beat_data(int beat);
    bit [4095:0] data;
    for (int k = 0; k < RX_SYMS_PER_BEAT; k++)
      data[32*k+:32] = sym[beat*RX_SYMS_PER_BEAT+k];
    return data;
  endfunction
endclass

class mgw_rx_source;
  virtual mgw_dm_tb_if vif;
  longint              cyc = 0;

  // Encoder side
  mgw_rx_bits_t        info_sent[$];
  mgw_rx_bits_t        coded[$];
  mgw_rx_bits_t        kept_info[$];
  bit                  info_keep[$];
  int                  enc_frames_sent = 0;
  int                  enc_frames_checked = 0;
  int                  enc_beat = 0;
  bit [511:0]          enc_rows[128];
  int                  enc_ready_percent = 100;
  bit                  enc_stalled = 0;
  bit [511:0]          enc_stalled_data;
  bit                  enc_stalled_user;
  bit                  enc_stalled_last;
  int                  enc_stalls = 0;

  // Staircase blocks through the encoder, chained from a zero block
  bit                  enc_blocks = 0;
  bit                  info_block[$];
  mgw_rx_bits_t        coded_blocks[$];
  mgw_rx_bits_t        kept_block_info[$];
  bit [127:0]          enc_chain[128];
  int                  enc_blocks_checked = 0;
  bit                  enc_chain_open = 0;

  // Symbol side
  mgw_rx_tx_plan       plans[int];
  mgw_rx_tx_plan       default_plan = new();
  mgw_rx_group         started[$];
  int                  groups_built = 0;
  int                  groups_sent = 0;
  int                  groups_cut = 0;
  mgw_rx_pace_e        pace = RX_PACE_LINE;
  mgw_rx_pace_e        group_pace[int];
  mgw_rx_pace_e        pace_now = RX_PACE_LINE;
  longint              beats_offered = 0;
  longint              pace_cycle = 0;
  longint              pattern_misses = 0;
  longint              sym_ready_low_count = 0;
  bit                  need_mark = 1;
  bit                  off_pattern = 0;
  int                  gaps[int];
  int                  cut_at[int];
  int                  beats_left_out = 0;

  // Decoder output stalls: a stall of 1 to info_stall_max cycles starts with this chance
  int                  info_stall_percent = 0;
  int                  info_stall_max = 8;
  int                  info_stall_left = 0;
  bit                  info_drive = 1;
  int                  first_after_reset_taken = 0;
  int                  first_after_reset_missed = 0;

  function new(virtual mgw_dm_tb_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.enc_in_tvalid  <= 1'b0;
    vif.enc_in_tuser   <= 1'b0;
    vif.enc_in_tlast   <= 1'b0;
    vif.enc_out_tready <= 1'b1;
    vif.sym_tvalid     <= 1'b0;
    vif.sym_tuser      <= 1'b0;
  endfunction

  // Drive frames of random information into the encoder
  task encode(int frames);
    for (int f = 0; f < frames; f++) begin
      encode_frame(119, 1);
      if (f % 16 == 15 || f == frames - 1)
        $display("[%0d] source: %0d frames into the encoder", cyc, enc_frames_sent);
    end
  endtask

  // Drive staircase blocks of random information into the encoder, which must be in the mode
  task encode_blocks(int blocks);
    for (int n = 0; n < blocks; n++) begin
      mgw_rx_bits_t info = new[RX_SC_INFO_BITS];
      bit [31:0]    word;
      for (int i = 0; i < RX_SC_INFO_BITS; i++) begin
        if (i % 32 == 0) word = $urandom;
        info[i] = word[i%32];
      end
      info_sent.push_back(info);
      info_keep.push_back(1);
      info_block.push_back(1);
      for (int beat = 0; beat < RX_SC_BEATS; beat++) begin
        bit [477:0] data = 0;
        for (int i = 0; i < 4; i++)
          for (int c = 0; c < 111; c++) data[111*i+c] = info[(4*beat+i)*111+c][0];
        vif.enc_in_tvalid <= 1'b1;
        vif.enc_in_tdata  <= data;
        vif.enc_in_tuser  <= beat == 0;
        vif.enc_in_tlast  <= beat == RX_SC_BEATS - 1;
        do @(posedge vif.clk); while (!(vif.enc_in_tready && vif.rst_n));
      end
      vif.enc_in_tvalid <= 1'b0;
      vif.enc_in_tuser  <= 1'b0;
      vif.enc_in_tlast  <= 1'b0;
      enc_frames_sent++;
      if (n % 48 == 47 || n == blocks - 1)
        $display("[%0d] source: %0d blocks into the encoder", cyc, n + 1);
    end
  endtask

  // Send one frame ending at beat last. A cut frame carries zero rows after its last beat and
  // is checked but not kept for the symbol stream.
  task encode_frame(int last, bit keep);
    mgw_rx_bits_t info = new[RX_INFO_BITS];
    bit [31:0]    word;
    for (int i = 0; i < RX_INFO_BITS; i++) begin
      if (i % 32 == 0) word = $urandom;
      info[i] = i < 2 * (last + 1) * 239 ? word[i%32] : 1'b0;
    end
    info_sent.push_back(info);
    info_keep.push_back(keep);
    info_block.push_back(0);
    for (int beat = 0; beat <= last; beat++) begin
      bit [477:0] data = 0;
      for (int c = 0; c < 239; c++) begin
        data[c] = info[2*beat*239+c][0];
        if (beat < 119) data[239+c] = info[(2*beat+1)*239+c][0];
      end
      vif.enc_in_tvalid <= 1'b1;
      vif.enc_in_tdata  <= data;
      vif.enc_in_tuser  <= beat == 0;
      vif.enc_in_tlast  <= beat == last;
      do @(posedge vif.clk); while (!(vif.enc_in_tready && vif.rst_n));
    end
    vif.enc_in_tvalid <= 1'b0;
    vif.enc_in_tuser  <= 1'b0;
    vif.enc_in_tlast  <= 1'b0;
    enc_frames_sent++;
  endtask

  // Collect coded frames and compare them with the model's encoding
  function void enc_step();
    if (!vif.rst_n) begin
      if (enc_beat != 0) $fatal(1, "source: reset cut a coded frame at beat %0d", enc_beat);
      enc_stalled = 0;
      enc_chain_open = 0;
      return;
    end

    // Hold a stalled coded beat to the AXI rules
    if (enc_stalled && (vif.enc_out_tvalid !== 1'b1 || vif.enc_out_tdata !== enc_stalled_data ||
                        vif.enc_out_tuser[0] !== enc_stalled_user || vif.enc_out_tlast !== enc_stalled_last))
      $fatal(1, "source: coded beat %0d changed or dropped while stalled", enc_beat);
    enc_stalled = vif.enc_out_tvalid && !vif.enc_out_tready;
    if (enc_stalled) begin
      enc_stalls++;
      enc_stalled_data = vif.enc_out_tdata;
      enc_stalled_user = vif.enc_out_tuser[0];
      enc_stalled_last = vif.enc_out_tlast;
    end

    if (!(vif.enc_out_tvalid && vif.enc_out_tready)) return;
    if (enc_frames_checked < info_block.size() && info_block[enc_frames_checked]) begin
      block_step();
      return;
    end
    if (vif.enc_out_tuser[0] !== (enc_beat == 0) || vif.enc_out_tlast !== (enc_beat == 127))
      $fatal(1, "source: coded beat %0d has tuser %b tlast %b", enc_beat, vif.enc_out_tuser[0],
             vif.enc_out_tlast);
    enc_rows[enc_beat] = vif.enc_out_tdata;
    if (enc_beat < 127) begin
      enc_beat++;
      return;
    end
    enc_beat = 0;
    begin
      mgw_rx_bits_t code = new[RX_FRAME_BITS];
      byte          info[RX_INFO_BITS];
      byte          model[RX_FRAME_BITS];
      int           wrong = 0;
      if (enc_frames_checked >= info_sent.size())
        $fatal(1, "source: coded frame %0d without information", enc_frames_checked);
      for (int k = 0; k < 128; k++)
        for (int c = 0; c < 512; c++) code[512*k+c] = enc_rows[k][c];
      foreach (info[i]) info[i] = info_sent[enc_frames_checked][i];
      mgw_rx_model_encode(info, model);
      foreach (code[i]) wrong += code[i] != model[i];
      if (wrong != 0)
        $fatal(1, "source: coded frame %0d differs from the model in %0d bits", enc_frames_checked,
               wrong);
      enc_chain_open = 0;
      if (info_keep[enc_frames_checked]) begin
        coded.push_back(code);
        kept_info.push_back(info_sent[enc_frames_checked]);
      end
      enc_frames_checked++;
    end
  endfunction

  // Collect a coded block and compare it with the encoder model's chain
  function void block_step();
    if (vif.enc_out_tuser[0] !== (enc_beat == 0) || vif.enc_out_tlast !== (enc_beat == RX_SC_BEATS - 1))
      $fatal(1, "source: coded block beat %0d has tuser %b tlast %b", enc_beat,
             vif.enc_out_tuser[0], vif.enc_out_tlast);
    enc_rows[enc_beat] = vif.enc_out_tdata;
    if (enc_beat < RX_SC_BEATS - 1) begin
      enc_beat++;
      return;
    end
    enc_beat = 0;
    begin
      mgw_rx_bits_t code = new[RX_SC_BITS];
      bit [110:0]   info[128];
      bit [127:0]   model[128];
      int           wrong = 0;
      for (int r = 0; r < 128; r++)
        for (int c = 0; c < 111; c++) info[r][c] = info_sent[enc_frames_checked][r*111+c][0];
      if (!enc_chain_open) enc_chain = '{default: '0};
      enc_chain_open = 1;
      mgw_rx_enc_sc_block(enc_chain, info, model);
      for (int k = 0; k < RX_SC_BEATS; k++)
        for (int c = 0; c < 512; c++) code[512*k+c] = enc_rows[k][c];
      for (int r = 0; r < 128; r++)
        for (int c = 0; c < 128; c++) wrong += code[128*r+c] != model[r][c];
      if (wrong != 0)
        $fatal(1, "source: coded block %0d differs from the encoder model in %0d bits",
               enc_blocks_checked, wrong);
      enc_chain = model;
      coded_blocks.push_back(code);
      kept_block_info.push_back(info_sent[enc_frames_checked]);
      enc_blocks_checked++;
      enc_frames_checked++;
    end
  endfunction

  task monitor();
    forever begin
      @(posedge vif.clk);
      cyc++;
      enc_step();
      vif.enc_out_tready <= $urandom_range(99, 0) < enc_ready_percent;
      if (info_stall_left > 0) info_stall_left--;
      else if ($urandom_range(99, 0) < info_stall_percent)
        info_stall_left = $urandom_range(info_stall_max, 1);
      if (info_drive) vif.info_tready <= info_stall_left == 0;
    end
  endtask

  function mgw_rx_tx_plan plan_of(int index);
    return plans.exists(index) ? plans[index] : default_plan;
  endfunction

  // Take three coded frames or twelve blocks as the next group once they are there
  function mgw_rx_group next_group();
    mgw_rx_group   group;
    mgw_rx_tx_plan next = plan_of(groups_built);
    int            units = next.blocks ? RX_SC_BLOCKS : 3;
    if ((next.blocks ? coded_blocks.size() : coded.size()) < units) return null;
    group = new();
    group.index = groups_built;
    group.unit_bits = next.blocks ? RX_SC_BITS : RX_FRAME_BITS;
    group.code = new[units];
    group.info = new[units];
    for (int f = 0; f < units; f++) begin
      group.code[f] = next.blocks ? coded_blocks.pop_front() : coded.pop_front();
      group.info[f] = next.blocks ? kept_block_info.pop_front() : kept_info.pop_front();
    end
    group.plan = next;
    group.channel_seed = $urandom;
    group.make_labels();
    group.map_symbols();
    groups_built++;
    return group;
  endfunction

  // Leave out beats of the pattern before beat k of group g, one a cycle at full rate
  function void leave_out(int g, int k, int beats);
    gaps[RX_GROUP_BEATS*g+k] = beats;
  endfunction

  function mgw_rx_pace_e pace_of(int index);
    return group_pace.exists(index) ? group_pace[index] : pace;
  endfunction

  // Beats of a pace that leaves beats out of the line-rate pattern reach the decoder with the
  // demapper's fixed latency
  static function bit line_subset(mgw_rx_pace_e p);
    return p == RX_PACE_LINE || p == RX_PACE_LINE_TWO_THIRDS;
  endfunction

  function bit offer_now(mgw_rx_pace_e p);
    bit line = (49 * (pace_cycle + 1)) / 80 > (49 * pace_cycle) / 80;
    case (p)
      RX_PACE_LINE:            return line;
      RX_PACE_TWO_THIRDS:      return (49 * (pace_cycle + 1)) / 120 > (49 * pace_cycle) / 120;
      RX_PACE_LINE_TWO_THIRDS: return line && ((49 * pace_cycle) / 80) % 3 != 2;
      default:                 return 1;
    endcase
  endfunction

  // Send groups as symbol beats. A datapath reset abandons the group in flight, and the next
  // group starts marked in the first cycle after the reset.
  task send(int count);
    mgw_rx_group group = null;
    int          beat = 0;
    bit          holding = 0;
    bit          after_reset = 0;
    bit          rst_n_prev = 1;
    int          done = 0;
    int          gap_left = 0;
    off_pattern = 0;
    while (done < count) begin
      bit offer;

      // Take the pace of a group when the group is taken, so that it holds for all its beats
      if (group == null) begin
        group = next_group();
        if (group != null) pace_now = pace_of(group.index);
      end
      offer = after_reset || offer_now(group != null ? pace_now : pace);
      if (!holding && group != null && gap_left == 0 && gaps.exists(RX_GROUP_BEATS * group.index + beat)) begin
        gap_left = gaps[RX_GROUP_BEATS*group.index+beat];
        gaps.delete(RX_GROUP_BEATS * group.index + beat);
      end
      if (gap_left > 0 && offer && !holding) begin
        offer = 0;
        gap_left--;
        beats_left_out++;
      end
      if (after_reset && offer && !holding) off_pattern = 1;
      if (!holding && offer && group == null) pattern_misses++;
      if (!holding && offer && group != null) begin
        vif.sym_tvalid <= 1'b1;
        vif.sym_tdata  <= group.beat_data(beat);
        vif.sym_tuser  <= beat == 0 && (group.plan.mark || need_mark);
        holding = 1;
        beats_offered++;
      end else if (!holding) begin
        vif.sym_tvalid <= 1'b0;
        vif.sym_tuser  <= 1'b0;
      end
      @(posedge vif.clk);
      pace_cycle++;

      // Count cycles without ready outside a reset
      if (rst_n_prev && vif.rst_n && !vif.sym_tready) sym_ready_low_count++;
      if (after_reset && rst_n_prev && holding) begin
        if (vif.sym_tvalid && vif.sym_tready) first_after_reset_taken++;
        else first_after_reset_missed++;
      end
      rst_n_prev = vif.rst_n;

      // Abandon a started group on a datapath reset
      if (!vif.rst_n) begin
        if (beat != 0) begin
          groups_cut++;
          done++;
          group = null;
        end
        beat = 0;
        holding = 0;
        after_reset = 1;
        need_mark = 1;
        vif.sym_tvalid <= 1'b0;
        vif.sym_tuser  <= 1'b0;
        continue;
      end

      if (holding && vif.sym_tvalid && vif.sym_tready) begin
        holding = 0;
        if (beat == 0) begin
          started.push_back(group);
          after_reset = 0;
          need_mark = 0;
        end
        if (cut_at.exists(group.index) && beat == cut_at[group.index] - 1) begin

          // End the group early, so that the next one starts with a resynchronisation
          beat = 0;
          done++;
          groups_cut++;
          need_mark = 1;
          group = null;
        end else if (beat == RX_GROUP_BEATS - 1) begin
          beat = 0;
          done++;
          groups_sent++;
          group = null;
          if (groups_sent % 4 == 0 || done == count)
            $display("[%0d] source: %0d groups sent", cyc, groups_sent);
        end else beat++;
      end
    end
    vif.sym_tvalid <= 1'b0;
    vif.sym_tuser  <= 1'b0;
  endtask
endclass
