// Register reference and information checker

class mgw_rx_expect;
  int            seq;
  int            group;
  int            frame;
  mgw_rx_dec_cfg cfg;
  byte           info[RX_INFO_BITS];
  int            res[16];
  bit [31:0]     status;
  mgw_rx_bits_t  sent;
endclass

class mgw_rx_checker;
  virtual mgw_dm_tb_if vif;
  bit                  hard;
  mgw_rx_source        src;
  longint              cyc = 0;
  longint              watchdog = 400000;
  bit                  verbose = 0;

  // Demapper registers
  bit                  dm_valid = 0;
  bit                  dm_pending = 0;
  bit                  dm_pending_sys = 0;
  int                  commits_applied = 0;
  int                  sys_commits_applied = 0;
  int                  table_id = 0;

  // Decoder registers
  mgw_rx_dec_cfg       dec_shadow = new();
  mgw_rx_dec_cfg       dec_active = new();
  bit                  dec_pending = 0;
  longint              dec_apply_window = -1000;

  // Symbol stream
  bit                  synced = 0;
  int                  beat = 0;
  bit                  group_demapped = 0;
  int                  groups_started = 0;
  int                  groups_demapped = 0;
  int                  groups_discarded = 0;
  int                  flywheel_starts = 0;
  int                  group_table[$];
  int                  group_syms[];
  int                  frame_seq[3];
  mgw_rx_dec_cfg       frame_cfg[3];
  bit                  frame_open[3];
  int                  seq_next = 0;
  longint              last_frame_start = -1000;

  // Output frames
  mgw_rx_expect        expect_q[$];
  int                  out_beat = 0;
  byte                 out_info[];
  int                  frames_expected = 0;
  int                  frames_checked = 0;
  int                  frames_missing = 0;
  int                  frames_flushed = 0;
  int                  frames_cut = 0;
  int                  frames_clean = 0;
  bit                  check_sent = 0;
  int                  halves_seen[int];
  bit                  rst_n_prev = 0;
  bit                  presetn_prev = 0;

  function new(virtual mgw_dm_tb_if vif, bit hard, mgw_rx_source src);
    this.vif  = vif;
    this.hard = hard;
    this.src  = src;
    group_syms = new[RX_GROUP_SYMS];
    out_info = new[RX_INFO_BITS];
    mgw_dm_dpi_clear(RX_SLOT_SHADOW);
    mgw_dm_dpi_clear(RX_SLOT_ACTIVE);
  endfunction

  // Reset the register reference
  function void regs_reset();
    mgw_dm_dpi_clear(RX_SLOT_SHADOW);
    dm_valid       = 0;
    dm_pending     = 0;
    dm_pending_sys = 0;
    dec_shadow     = new();
    dec_active     = new();
    dec_pending    = 0;
  endfunction

  static function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strobe);
    for (int b = 0; b < 4; b++) if (strobe[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  function bit [31:0] mag_word(int slot, int dim, int half);
    bit [31:0] word = 0;
    for (int k = 0; k < 4; k++) word[8*k+:6] = mgw_dm_dpi_get_mag(slot, dim, 4 * half + k);
    return word;
  endfunction

  // Track a completed APB write
  function void apb_write(bit [12:0] address, bit [31:0] data, bit [3:0] strobe);
    bit [11:0] offset = address[11:0];
    if (address[12]) begin
      if (offset == 12'h008) begin
        mgw_dm_dpi_set_shift(RX_SLOT_SHADOW,
                            merge(mgw_dm_dpi_get_shift(RX_SLOT_SHADOW), data, strobe) & 'hF);
      end else if (offset == 12'h00C) begin
        if (strobe[0] && (data[0] || data[1])) begin
          dm_pending = 1;
          dm_pending_sys |= data[1];
        end
      end else if (offset >= 12'h040 && offset <= 12'h05C && offset[1:0] == 0) begin
        int        dim = (offset - 12'h040) / 8;
        int        half = ((offset - 12'h040) / 4) % 2;
        bit [31:0] word = merge(mag_word(RX_SLOT_SHADOW, dim, half), data, strobe);
        for (int k = 0; k < 4; k++) mgw_dm_dpi_set_mag(RX_SLOT_SHADOW, dim, 4 * half + k, word[8*k+:6]);
      end else if (offset >= 12'h100 && offset <= 12'h1FC && offset[1:0] == 0) begin
        int label = (offset - 12'h100) / 4;
        bit [31:0] word = merge(mgw_dm_dpi_get_point(RX_SLOT_SHADOW, label), data, strobe);
        mgw_dm_dpi_set_point(RX_SLOT_SHADOW, label, word[15:0]);
      end
      return;
    end

    // Refuse a decoder shadow write near a commit, because the decoder takes the shadow when the
    // start of frame reaches it, up to 16 cycles after the symbol beat that completed it
    if (offset >= 12'h008 && offset <= 12'h014 && (dec_pending || cyc <= dec_apply_window))
      $fatal(1, "checker: decoder shadow write at 0x%03h while the commit may be applied", offset);
    case (offset)
      12'h008: dec_shadow.write_ctrl(merge(dec_shadow.ctrl_word(), data, strobe));
      12'h00C: dec_shadow.write_scale(merge(dec_shadow.scale_word(), data, strobe));
      12'h010: dec_shadow.write_weights(merge(dec_shadow.weights_word(), data, strobe));
      12'h014: dec_shadow.write_thresh(merge(dec_shadow.thresh_word(), data, strobe));
      12'h018: if (strobe[0] && data[0]) $fatal(1, "checker: direct decoder commits are not modelled");
      default: ;
    endcase
  endfunction

  // Apply a pending commit at a group start
  function void group_start(bit resync);
    if (resync && verbose) $display("[%0d] checker: resynchronisation at beat %0d", cyc, beat);
    for (int f = 0; f < 3; f++) frame_open[f] = 0;
    if (dm_pending && presetn_prev) begin
      mgw_dm_dpi_copy(RX_SLOT_ACTIVE, RX_SLOT_SHADOW);
      dm_valid = 1;
      commits_applied++;
      table_id++;
      if (dm_pending_sys) begin
        sys_commits_applied++;
        dec_pending = 1;
      end
      dm_pending = 0;
      dm_pending_sys = 0;
    end
    group_demapped = dm_valid && presetn_prev;
    groups_started++;
    if (group_demapped) groups_demapped++;
    else if (presetn_prev) groups_discarded++;
    group_table.push_back(group_demapped ? table_id : -1);
    if (verbose)
      $display("[%0d] checker: group %0d %s with table %0d", cyc, groups_started - 1,
               group_demapped ? "demapped" : "discarded", table_id);
  endfunction

  // Give a frame its sequence number and decoder configuration where its first LLR beat completes
  function void frame_start(int f);
    if (dec_pending) begin
      dec_active       = dec_shadow.copy();
      dec_pending      = 0;
      dec_apply_window = cyc + 20;
    end
    if (!presetn_prev) dec_active = new();
    frame_seq[f]         = seq_next;
    frame_cfg[f]         = dec_active.copy();
    frame_open[f]        = 1;
    last_frame_start     = cyc;
    seq_next             = (seq_next + 1) & 16'hFFFF;
  endfunction

  // Predict a frame from the symbols with the group's table
  function void frame_expect(int f);
    mgw_rx_expect record = new();
    byte          llr[RX_FRAME_BITS];
    byte          info[RX_INFO_BITS];
    int           model_cfg[16];
    int           first_sym = (RX_FRAME_BITS * f) / 6;
    int           last_sym = (RX_FRAME_BITS * f + RX_FRAME_BITS - 1) / 6;
    for (int s = first_sym; s <= last_sym; s++) begin
      int label = hard ? mgw_dm_dpi_label(RX_SLOT_ACTIVE, group_syms[s]) : 0;
      for (int b = 0; b < 6; b++) begin
        int n = 6 * s + b - RX_FRAME_BITS * f;
        if (n < 0 || n >= RX_FRAME_BITS) continue;
        llr[n] = hard ? byte'((label >> b) & 1) : byte'(mgw_dm_dpi_llr(RX_SLOT_ACTIVE, group_syms[s], b));
      end
    end
    record.seq   = frame_seq[f];
    record.group = groups_started - 1;
    record.frame = f;
    record.cfg   = frame_cfg[f];
    record.cfg.to_model(hard, model_cfg);
    mgw_rx_model_decode(model_cfg, llr, info, record.res);
    record.info = info;
    record.status = mgw_rx_model_status(record.res, record.seq);
    if (check_sent && src != null && record.group < src.started.size())
      record.sent = src.started[record.group].info[f];
    expect_q.push_back(record);
    frames_expected++;
    if (verbose)
      $display("[%0d] checker: seq %0d expected from group %0d frame %0d, %s, status 0x%08h", cyc,
               record.seq, record.group, f, record.cfg.text(), record.status);
  endfunction

  // Follow the demapper's group count
  function void symbol_step();
    bit [4095:0] data;
    bit          mark;
    if (!(vif.sym_tvalid && vif.sym_tready)) return;
    data = vif.sym_tdata;
    mark = vif.sym_tuser[0];
    if (!synced) begin
      if (!mark) return;
      synced = 1;
      beat = 0;
      group_start(0);
    end else if (beat == RX_GROUP_BEATS) begin
      beat = 0;
      if (!mark) flywheel_starts++;
      group_start(0);
    end else if (mark) begin
      group_start(1);
      beat = 0;
    end
    for (int k = 0; k < RX_SYMS_PER_BEAT; k++) group_syms[beat*RX_SYMS_PER_BEAT+k] = data[32*k+:32];
    if (group_demapped) begin
      case (beat)
        0:   frame_start(0);
        86:  frame_start(1);
        171: frame_start(2);
        default: ;
      endcase
      case (beat)
        85:  if (frame_open[0]) frame_expect(0);
        170: if (frame_open[1]) frame_expect(1);
        255: if (frame_open[2]) frame_expect(2);
        default: ;
      endcase
    end
    beat++;
  endfunction

  // Check one output beat and a whole frame at its last beat
  function void output_step();
    bit [33:0] user;
    if (!(vif.info_tvalid && vif.info_tready)) return;
    user = vif.info_tuser;
    if (user[0] && out_beat != 0) begin
      frames_cut++;
      out_beat = 0;
    end
    if (user[0] !== (out_beat == 0) || user[1] !== (out_beat < 119) || vif.info_tlast !== (out_beat == 119))
      $fatal(1, "checker: output beat %0d has tuser %b tlast %b", out_beat, user[1:0], vif.info_tlast);
    if (out_beat != 119 && user[33:2] !== 0) $fatal(1, "checker: status set on output beat %0d", out_beat);
    if (out_beat == 119 && vif.info_tdata[477:239] !== 0)
      $fatal(1, "checker: upper field of output beat 119 not zero");
    if ($isunknown(vif.info_tdata) || $isunknown(user)) $fatal(1, "checker: unknown output bits");
    for (int c = 0; c < 239; c++) begin
      out_info[2*out_beat*239+c] = vif.info_tdata[c];
      if (out_beat < 119) out_info[(2*out_beat+1)*239+c] = vif.info_tdata[239+c];
    end
    if (out_beat < 119) begin
      out_beat++;
      return;
    end
    out_beat = 0;
    finish_frame(user[33:2]);
  endfunction

  function void finish_frame(bit [31:0] status);
    mgw_rx_expect record;
    int           seq = status[15:0];
    int           wrong = 0;
    while (expect_q.size() > 0 && expect_q[0].seq != seq) begin
      $display("[%0d] checker: seq %0d (group %0d frame %0d) did not leave", cyc, expect_q[0].seq,
               expect_q[0].group, expect_q[0].frame);
      void'(expect_q.pop_front());
      frames_missing++;
    end
    if (expect_q.size() == 0) $fatal(1, "checker: output frame seq %0d was not expected", seq);
    record = expect_q.pop_front();
    if (status !== record.status)
      $fatal(1, "checker: seq %0d (group %0d frame %0d) status 0x%08h, model 0x%08h with %s", seq,
             record.group, record.frame, status, record.status, record.cfg.text());
    foreach (out_info[i]) begin
      if (out_info[i] != record.info[i]) begin
        if (wrong < 4)
          $display("checker: seq %0d row %0d column %0d is %0d, model %0d", seq, i / 239, i % 239,
                   out_info[i], record.info[i]);
        wrong++;
      end
    end
    if (wrong != 0)
      $fatal(1, "checker: seq %0d (group %0d frame %0d) has %0d information bits unlike the model",
             seq, record.group, record.frame, wrong);
    if (record.sent.size() != 0) begin
      foreach (out_info[i]) wrong += out_info[i] != record.sent[i];
      if (wrong != 0)
        $fatal(1, "checker: seq %0d (group %0d frame %0d) has %0d information bits unlike the source",
               seq, record.group, record.frame, wrong);
      frames_clean++;
    end
    halves_seen[status[19:16]]++;
    frames_checked++;
    if (verbose || frames_checked % 12 == 0)
      $display("[%0d] checker: %0d frames match the model, last seq %0d status 0x%08h", cyc,
               frames_checked, seq, status);
  endfunction

  // Drop what the datapath held
  function void datapath_reset();
    frames_flushed += expect_q.size();
    expect_q.delete();
    if (out_beat != 0) frames_cut++;
    out_beat = 0;
    synced = 0;
    beat = 0;
    group_demapped = 0;
    seq_next = 0;
    for (int f = 0; f < 3; f++) frame_open[f] = 0;
  endfunction

  task monitor();
    forever begin
      @(posedge vif.clk);
      cyc++;
      if (cyc > watchdog) $fatal(1, "watchdog: test still running after %0d cycles", watchdog);

      // Take stream events with the registers as they stood in the cycle
      if (!vif.rst_n) begin
        if (rst_n_prev) output_step();
        datapath_reset();
      end else begin
        symbol_step();
        output_step();
      end
      rst_n_prev = vif.rst_n;

      // Land register writes at the end of their access phase
      if (vif.presetn && presetn_prev && vif.psel && vif.penable && vif.pready && vif.pwrite)
        apb_write(vif.paddr, vif.pwdata, vif.pstrb);

      // Refuse presetn near a frame start for the same reason
      if (!vif.presetn) begin
        if (presetn_prev && cyc - last_frame_start < 20)
          $fatal(1, "checker: presetn within 20 cycles of a frame start is not predicted");
        regs_reset();
      end
      presetn_prev = vif.presetn;
    end
  endtask

  // Wait until every expected frame has left
  task drain(int quiet = 1200);
    longint start = cyc;
    while (expect_q.size() != 0 && cyc - start < 20000) @(posedge vif.clk);
    repeat (quiet) @(posedge vif.clk);
    frames_missing += expect_q.size();
    expect_q.delete();
  endtask

  function string summary();
    return $sformatf({"%0d groups started (%0d unmarked), %0d demapped, %0d discarded, ",
                      "%0d commits (%0d system), %0d frames expected, %0d checked, ",
                      "%0d against the source, %0d missing, %0d flushed, %0d cut"},
                     groups_started, flywheel_starts, groups_demapped, groups_discarded,
                     commits_applied, sys_commits_applied, frames_expected, frames_checked,
                     frames_clean, frames_missing, frames_flushed, frames_cut);
  endfunction
endclass
