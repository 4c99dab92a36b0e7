// Staircase output port checker

`include "mgw_defs.vh"

module mgw_sc_port_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         presetn,
    input wire         cfg_commit,
    input wire         s_axis_llr_tvalid,
    input wire         s_axis_llr_tready,
    input wire [  0:0] s_axis_llr_tuser,
    input wire         s_axis_llr_tlast,
    input wire         m_axis_info_tvalid,
    input wire         m_axis_info_tready,
    input wire [477:0] m_axis_info_tdata,
    input wire [ 33:0] m_axis_info_tuser,
    input wire         m_axis_info_tlast,
    input wire         psel,
    input wire         penable,
    input wire         pwrite,
    input wire [ 11:0] paddr,
    input wire [ 31:0] pwdata,
    input wire [  3:0] pstrb,
    input wire         pready,
    input wire         pslverr
);

  // Mode bits of the register file
  bit     shadow_stair;
  bit     active_stair;
  bit     pending;

  // Starts of frame by sequence number
  bit     seq_stair      [65536];
  bit     seq_complete   [65536];
  longint seq_t0         [65536];
  longint seq_index      [65536];

  longint cycle;
  int     seq_next;
  longint sof_count;
  bit     filling;
  int     fill_seq;
  int     fill_beat;

  // Output frame in progress
  bit     out_started;
  int     out_beat;
  longint out_first;
  bit     format_bad;
  string  format_reason;
  longint prev_leave;
  longint prev_index;
  int     blocks_checked;

  initial begin
    shadow_stair   = 1'b0;
    active_stair   = 1'b0;
    pending        = 1'b0;
    cycle          = 0;
    blocks_checked = 0;
    clear_datapath();
  end

  function automatic void clear_datapath();
    seq_next    = 0;
    sof_count   = 0;
    filling     = 1'b0;
    out_started = 1'b0;
    out_beat    = 0;
    format_bad  = 1'b0;
    prev_leave  = -100000;
    prev_index  = -1;
  endfunction

  function automatic void cut_block();
    filling = 1'b0;
  endfunction

  // Follow the input stream
  function automatic void input_beat();
    if (s_axis_llr_tuser[0]) begin
      cut_block();
      if (pending) begin
        active_stair = shadow_stair;
        pending      = 1'b0;
      end
      seq_stair[seq_next]    = active_stair;
      seq_complete[seq_next] = 1'b0;
      seq_t0[seq_next]       = cycle;
      seq_index[seq_next]    = sof_count;
      fill_seq               = seq_next;
      fill_beat              = 1;
      filling                = active_stair && !s_axis_llr_tlast;
      seq_next               = (seq_next + 1) % 65536;
      sof_count++;
    end else if (filling) begin
      if (fill_beat < 31 && s_axis_llr_tlast || fill_beat == 31 && !s_axis_llr_tlast) cut_block();
      else if (fill_beat == 31) begin
        seq_complete[fill_seq] = 1'b1;
        filling = 1'b0;
      end else fill_beat++;
    end
  endfunction

  function automatic void mark(bit bad, string reason);
    if (bad && !format_bad) begin
      format_bad    = 1'b1;
      format_reason = reason;
    end
  endfunction

  // Check one output beat against the block format
  function automatic void output_beat();
    bit [31:0] status = m_axis_info_tuser[33:2];
    mark(m_axis_info_tuser[0] !== (out_beat == 0), $sformatf("tuser[0] wrong on beat %0d", out_beat
         ));
    mark(m_axis_info_tuser[1] !== 1'b1, $sformatf("tuser[1] low on beat %0d", out_beat));
    mark(out_beat != 31 && status !== 0, $sformatf("status set on beat %0d", out_beat));
    mark(m_axis_info_tlast !== (out_beat == 31), $sformatf("tlast wrong on beat %0d", out_beat));
    mark(m_axis_info_tdata[477:444] !== 0, $sformatf("tdata[477:444] not zero on beat %0d", out_beat
         ));
  endfunction

  // Judge a whole output frame by the mode its start of frame took
  function automatic void finish_frame();
    int     seq = m_axis_info_tuser[17:2];
    longint latency;
    if (seq_index[seq] <= prev_index)
      $error("sc port: output seq %0d repeated or out of order", seq);
    prev_index = seq_index[seq];
    if (!seq_stair[seq]) begin
      if (out_beat == 31) $error("sc port: product-mode seq %0d left as a 32-beat block", seq);
      return;
    end
    latency = out_first - seq_t0[seq];
    if (out_beat != 31) $error("sc port: block seq %0d left with %0d beats", seq, out_beat + 1);
    if (format_bad) $error("sc port: block seq %0d %s", seq, format_reason);
    if (!seq_complete[seq]) $error("sc port: block seq %0d left without a complete input", seq);
    if (latency < `MGW_LATENCY_S)
      $error("sc port: block seq %0d left after %0d cycles", seq, latency);
    if (prev_leave < seq_t0[seq] + `MGW_LATENCY_S && latency != `MGW_LATENCY_S)
      $error("sc port: block seq %0d took %0d cycles with egress free", seq, latency);
    if (prev_leave >= seq_t0[seq] + `MGW_LATENCY_S && out_first != prev_leave + 1)
      $error(
          "sc port: block seq %0d started %0d cycles after the last beat before it",
          seq,
          out_first - prev_leave
      );
    blocks_checked++;
  endfunction

  always @(posedge clk) begin
    cycle++;

    // Track the staircase bit through writes, commits and presetn
    if (!presetn) begin
      shadow_stair = 1'b0;
      active_stair = 1'b0;
      pending      = 1'b0;
    end

    if (!rst_n) clear_datapath();
    else begin
      if (s_axis_llr_tvalid && s_axis_llr_tready) input_beat();
      if (filling && cycle >= seq_t0[fill_seq] + 31 + `MGW_SC_GAP) cut_block();

      if (m_axis_info_tvalid) begin
        if (!out_started) begin
          out_started = 1'b1;
          out_first   = cycle;
          format_bad  = 1'b0;
        end
        if (m_axis_info_tready) begin
          output_beat();
          if (m_axis_info_tlast) begin
            finish_frame();
            out_started = 1'b0;
            out_beat    = 0;
            prev_leave  = cycle;
          end else out_beat++;
        end
      end
    end

    if (presetn && psel && penable && pready && pwrite && !pslverr) begin
      if (paddr == 12'h008 && pstrb[0]) shadow_stair = pwdata[3];
      if (paddr == 12'h018 && pstrb[0] && pwdata[0]) pending = 1'b1;
    end
    if (presetn && cfg_commit) pending = 1'b1;
  end

  final $display("sc port: %0d staircase blocks checked", blocks_checked);

endmodule

bind mgw_top mgw_sc_port_chk u_sc_port_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .presetn           (presetn),
    .cfg_commit        (cfg_commit),
    .s_axis_llr_tvalid (s_axis_llr_tvalid),
    .s_axis_llr_tready (s_axis_llr_tready),
    .s_axis_llr_tuser  (s_axis_llr_tuser),
    .s_axis_llr_tlast  (s_axis_llr_tlast),
    .m_axis_info_tvalid(m_axis_info_tvalid),
    .m_axis_info_tready(m_axis_info_tready),
    .m_axis_info_tdata (m_axis_info_tdata),
    .m_axis_info_tuser (m_axis_info_tuser),
    .m_axis_info_tlast (m_axis_info_tlast),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .paddr             (paddr),
    .pwdata            (pwdata),
    .pstrb             (pstrb),
    .pready            (pready),
    .pslverr           (pslverr)
);
