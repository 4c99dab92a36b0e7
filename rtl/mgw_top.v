// Mangawhai-FEC decoder top level

`include "mgw_defs.vh"

module mgw_top #(
    parameter HARD = 0
) (
    input wire clk,
    input wire rst_n,
    input wire presetn,
    input wire cfg_commit,

    input  wire                                         s_axis_llr_tvalid,
    output wire                                         s_axis_llr_tready,
    input  wire [`MGW_LLR_PER_BEAT*`MGW_IN_W(HARD)-1:0] s_axis_llr_tdata,
    input  wire [                                  0:0] s_axis_llr_tuser,
    input  wire                                         s_axis_llr_tlast,

    output wire                         m_axis_info_tvalid,
    input  wire                         m_axis_info_tready,
    output wire [      `MGW_INFO_W-1:0] m_axis_info_tdata,
    output wire [`MGW_INFO_TUSER_W-1:0] m_axis_info_tuser,
    output wire                         m_axis_info_tlast,

    input  wire                     s_axis_enc_tvalid,
    output wire                     s_axis_enc_tready,
    input  wire [`MGW_ENC_IN_W-1:0] s_axis_enc_tdata,
    input  wire [              0:0] s_axis_enc_tuser,
    input  wire                     s_axis_enc_tlast,

    output wire                      m_axis_enc_tvalid,
    input  wire                      m_axis_enc_tready,
    output wire [`MGW_ENC_OUT_W-1:0] m_axis_enc_tdata,
    output wire [               0:0] m_axis_enc_tuser,
    output wire                      m_axis_enc_tlast,

    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    output wire irq
);

  localparam LANES = 16;
  localparam CH_W = `MGW_CH_W(HARD);
  localparam ST_W = `MGW_ST_W(HARD);
  localparam STRIPE_CH_W = `MGW_STRIPES * `MGW_N * CH_W;
  localparam STRIPE_ST_W = `MGW_STRIPES * `MGW_N * ST_W;
  localparam STRIPE_H_W = `MGW_STRIPES * `MGW_N;
  localparam COUNTERS = `MGW_COUNTERS;
  localparam COUNTER_W = `MGW_COUNTER_W;

  // Time base and configuration
  wire [      `MGW_STAMP_W-1:0] time_now;
  wire [        `MGW_CFG_W-1:0] cfg_next;
  wire                          cfg_take;

  // Ingress to frame store and scheduler
  wire                          fill_start;
  wire                          fill_abort;
  wire [        `MGW_SET_W-1:0] fill_set;
  wire                          fill_free;
  wire                          ch_wr_valid;
  wire [        `MGW_SET_W-1:0] ch_wr_set;
  wire [                   3:0] ch_wr_stripe;
  wire                          ch_wr_stair;
  wire                          ch_wr_half;
  wire [       STRIPE_CH_W-1:0] ch_wr_data;
  wire                          fill_done;
  wire                          sc_done;
  wire [        `MGW_SET_W-1:0] fill_rec_set;
  wire [        `MGW_SEQ_W-1:0] fill_rec_seq;
  wire [      `MGW_STAMP_W-1:0] fill_rec_stamp;
  wire [        `MGW_CFG_W-1:0] fill_rec_cfg;
  wire [   `MGW_SC_BLOCK_W-1:0] fill_rec_block;
  wire                          chain_break;
  wire                          flush_end;

  // Scheduler to frame store
  wire [         `MGW_SETS-1:0] st_busy;
  wire                          dec_start;
  wire [        `MGW_SET_W-1:0] dec_start_set;
  wire                          dec_drop;
  wire [        `MGW_SET_W-1:0] dec_drop_set;
  wire                          rd_req_valid;
  wire [        `MGW_TAG_W-1:0] rd_req_tag;

  // Frame store to engine and back
  wire                          eng_in_valid;
  wire [        `MGW_TAG_W-1:0] eng_in_tag;
  wire [ LANES*`MGW_LANE_W-1:0] eng_in_lane;
  wire [       STRIPE_CH_W-1:0] eng_in_ch;
  wire [       STRIPE_ST_W-1:0] eng_in_st;
  wire                          eng_early_valid;
  wire [        `MGW_TAG_W-1:0] eng_early_tag;
  wire [             LANES-1:0] eng_early_ok;
  wire [             LANES-1:0] eng_early_changed;
  wire                          eng_out_valid;
  wire [        `MGW_TAG_W-1:0] eng_out_tag;
  wire [       STRIPE_ST_W-1:0] eng_out_st;
  wire [             LANES-1:0] eng_out_ok;
  // Only the checkers read the lanes' change flags at the output, because the scheduler takes
  // them a cycle early.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             LANES-1:0] eng_out_changed;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [             LANES-1:0] eng_out_vetoed;
  wire [  LANES*`MGW_CNT_W-1:0] eng_out_ones;
  wire [  LANES*`MGW_CNT_W-1:0] eng_out_zeros;
  wire [           LANES*8-1:0] eng_out_ones_lo;
  wire [           LANES*8-1:0] eng_out_zeros_lo;

  // Scheduler to egress
  wire                          done_valid;
  wire [        `MGW_SET_W-1:0] done_set;
  wire [        `MGW_SEQ_W-1:0] done_seq;
  wire [      `MGW_STAMP_W-1:0] done_stamp;
  wire                          done_due;
  wire                          done_mode;
  wire                          status_valid;
  wire [                   3:0] status_halves;
  wire                          status_early;
  wire [        `MGW_CNT_W-1:0] status_fails;
  wire                          copy_valid;
  wire [   `MGW_SC_BLOCK_W-1:0] copy_block;
  wire [        `MGW_SEQ_W-1:0] copy_seq;
  wire [      `MGW_STAMP_W-1:0] copy_stamp;
  wire [                   3:0] copy_decodes;
  wire                          copy_chain_start;
  wire                          copy_chain_end;
  wire                          copy_status_valid;
  wire [        `MGW_CNT_W-1:0] copy_fails;
  wire                          copy_forced;

  // Egress to frame store
  wire                          eg_rd_valid;
  wire [        `MGW_SET_W-1:0] eg_rd_set;
  wire [                   3:0] eg_rd_stripe;
  wire                          eg_rd_stair;
  wire                          eg_rd_half;
  wire                          eg_drop;
  wire                          eg_rd_data_valid;
  wire [        STRIPE_H_W-1:0] eg_rd_h;
  wire                          eg_launch;
  wire [        `MGW_SET_W-1:0] eg_launch_set;
  wire                          eg_drain;
  wire [        `MGW_SET_W-1:0] eg_drain_set;

  // Monitor events
  wire                          ev_frame_in;
  wire                          ev_drop_sof;
  wire [                   1:0] ev_framing_err;
  wire                          ev_drop_decode;
  wire                          ev_half_valid;
  wire [       `MGW_ITER_W-1:0] ev_half_iter;
  wire [        `MGW_CNT_W-1:0] ev_half_fails;
  wire [        `MGW_CNT_W-1:0] ev_half_vetoes;
  wire                          ev_corr_valid;
  wire [       `MGW_CORR_W-1:0] ev_corr_ones;
  wire [       `MGW_CORR_W-1:0] ev_corr_zeros;
  wire                          ev_frame_out;
  wire                          ev_uncorrectable;
  wire                          ev_enc_frame;
  wire [                   1:0] ev_enc_framing_err;
  wire                          ev_chain_break;
  wire                          ev_drop_egress;
  wire                          snapshot;
  wire [COUNTERS*COUNTER_W-1:0] snap_counters;
  wire                          sat_event;
  wire                          enc_stair;

  mgw_ingress #(
      .HARD(HARD)
  ) u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_llr_tvalid(s_axis_llr_tvalid),
      .s_axis_llr_tready(s_axis_llr_tready),
      .s_axis_llr_tdata (s_axis_llr_tdata),
      .s_axis_llr_tuser (s_axis_llr_tuser),
      .s_axis_llr_tlast (s_axis_llr_tlast),
      .time_now         (time_now),
      .cfg_next         (cfg_next),
      .cfg_take         (cfg_take),
      .fill_set         (fill_set),
      .fill_free        (fill_free),
      .dec_drop         (dec_drop),
      .frame_out        (ev_frame_out),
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

  mgw_fbuf #(
      .HARD(HARD)
  ) u_fbuf (
      .clk              (clk),
      .rst_n            (rst_n),
      .ch_wr_valid      (ch_wr_valid),
      .ch_wr_set        (ch_wr_set),
      .ch_wr_stripe     (ch_wr_stripe),
      .ch_wr_stair      (ch_wr_stair),
      .ch_wr_half       (ch_wr_half),
      .ch_wr_data       (ch_wr_data),
      .rd_req_valid     (rd_req_valid),
      .rd_req_tag       (rd_req_tag),
      .eng_in_valid     (eng_in_valid),
      .eng_in_tag       (eng_in_tag),
      .eng_in_lane      (eng_in_lane),
      .eng_in_ch        (eng_in_ch),
      .eng_in_st        (eng_in_st),
      .eng_out_valid    (eng_out_valid),
      .eng_out_tag_early(eng_early_tag),
      .eng_out_tag      (eng_out_tag),
      .eng_out_st       (eng_out_st),
      .eg_rd_valid      (eg_rd_valid),
      .eg_rd_set        (eg_rd_set),
      .eg_rd_stripe     (eg_rd_stripe),
      .eg_rd_stair      (eg_rd_stair),
      .eg_rd_half       (eg_rd_half),
      .eg_rd_data_valid (eg_rd_data_valid),
      .eg_rd_h          (eg_rd_h),
      .fill_start       (fill_start),
      .fill_abort       (fill_abort),
      .fill_set         (fill_set),
      .fill_free        (fill_free),
      .dec_start        (dec_start),
      .dec_start_set    (dec_start_set),
      .dec_drop         (dec_drop),
      .dec_drop_set     (dec_drop_set),
      .st_busy          (st_busy),
      .eg_launch        (eg_launch),
      .eg_launch_set    (eg_launch_set),
      .eg_drain         (eg_drain),
      .eg_drain_set     (eg_drain_set)
  );

  mgw_sched #(
      .HARD (HARD),
      .LANES(LANES)
  ) u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_now         (time_now),
      .fill_done        (fill_done),
      .fill_rec_set     (fill_rec_set),
      .fill_rec_seq     (fill_rec_seq),
      .fill_rec_stamp   (fill_rec_stamp),
      .fill_rec_cfg     (fill_rec_cfg),
      .sc_done          (sc_done),
      .fill_rec_block   (fill_rec_block),
      .chain_break      (chain_break),
      .flush_end        (flush_end),
      .st_busy          (st_busy),
      .dec_start        (dec_start),
      .dec_start_set    (dec_start_set),
      .dec_drop         (dec_drop),
      .dec_drop_set     (dec_drop_set),
      .eg_drain         (eg_drain),
      .eg_drain_set     (eg_drain_set),
      .rd_req_valid     (rd_req_valid),
      .rd_req_tag       (rd_req_tag),
      .res_early_valid  (eng_early_valid),
      .res_early_ok     (eng_early_ok),
      .res_early_changed(eng_early_changed),
      .res_valid        (eng_out_valid),
      .res_tag          (eng_out_tag),
      .res_ok           (eng_out_ok),
      .res_vetoed       (eng_out_vetoed),
      .res_ones         (eng_out_ones),
      .res_zeros        (eng_out_zeros),
      .res_ones_lo      (eng_out_ones_lo),
      .res_zeros_lo     (eng_out_zeros_lo),
      .done_valid       (done_valid),
      .done_set         (done_set),
      .done_seq         (done_seq),
      .done_stamp       (done_stamp),
      .done_due         (done_due),
      .done_mode        (done_mode),
      .status_valid     (status_valid),
      .status_halves    (status_halves),
      .status_early     (status_early),
      .status_fails     (status_fails),
      .copy_valid       (copy_valid),
      .copy_block       (copy_block),
      .copy_seq         (copy_seq),
      .copy_stamp       (copy_stamp),
      .copy_decodes     (copy_decodes),
      .copy_chain_start (copy_chain_start),
      .copy_chain_end   (copy_chain_end),
      .copy_status_valid(copy_status_valid),
      .copy_fails       (copy_fails),
      .copy_forced      (copy_forced),
      .ev_drop_decode   (ev_drop_decode),
      .ev_half_valid    (ev_half_valid),
      .ev_half_iter     (ev_half_iter),
      .ev_half_fails    (ev_half_fails),
      .ev_half_vetoes   (ev_half_vetoes),
      .ev_corr_valid    (ev_corr_valid),
      .ev_corr_ones     (ev_corr_ones),
      .ev_corr_zeros    (ev_corr_zeros)
  );

  mgw_engine #(
      .HARD (HARD),
      .LANES(LANES)
  ) u_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (eng_in_valid),
      .in_tag           (eng_in_tag),
      .in_lane          (eng_in_lane),
      .in_ch            (eng_in_ch),
      .in_st            (eng_in_st),
      .out_early_valid  (eng_early_valid),
      .out_early_tag    (eng_early_tag),
      .out_early_ok     (eng_early_ok),
      .out_early_changed(eng_early_changed),
      .out_valid        (eng_out_valid),
      .out_tag          (eng_out_tag),
      .out_st           (eng_out_st),
      .out_ok           (eng_out_ok),
      .out_changed      (eng_out_changed),
      .out_vetoed       (eng_out_vetoed),
      .out_ones         (eng_out_ones),
      .out_zeros        (eng_out_zeros),
      .res_ones_lo      (eng_out_ones_lo),
      .res_zeros_lo     (eng_out_zeros_lo)
  );

  mgw_egress #(
      .HARD(HARD)
  ) u_egress (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_now          (time_now),
      .done_valid        (done_valid),
      .done_set          (done_set),
      .done_seq          (done_seq),
      .done_stamp        (done_stamp),
      .done_due          (done_due),
      .done_mode         (done_mode),
      .status_valid      (status_valid),
      .status_halves     (status_halves),
      .status_early      (status_early),
      .status_fails      (status_fails),
      .copy_valid        (copy_valid),
      .copy_block        (copy_block),
      .copy_seq          (copy_seq),
      .copy_stamp        (copy_stamp),
      .copy_decodes      (copy_decodes),
      .copy_chain_start  (copy_chain_start),
      .copy_chain_end    (copy_chain_end),
      .copy_status_valid (copy_status_valid),
      .copy_fails        (copy_fails),
      .copy_forced       (copy_forced),
      .eg_rd_valid       (eg_rd_valid),
      .eg_rd_set         (eg_rd_set),
      .eg_rd_stripe      (eg_rd_stripe),
      .eg_rd_stair       (eg_rd_stair),
      .eg_rd_half        (eg_rd_half),
      .eg_rd_data_valid  (eg_rd_data_valid),
      .eg_rd_h           (eg_rd_h),
      .eg_launch         (eg_launch),
      .eg_launch_set     (eg_launch_set),
      .eg_drain          (eg_drain),
      .eg_drain_set      (eg_drain_set),
      .m_axis_info_tvalid(m_axis_info_tvalid),
      .m_axis_info_tready(m_axis_info_tready),
      .m_axis_info_tdata (m_axis_info_tdata),
      .m_axis_info_tuser (m_axis_info_tuser),
      .m_axis_info_tlast (m_axis_info_tlast),
      .eg_drop           (eg_drop),
      .ev_frame_out      (ev_frame_out),
      .ev_uncorrectable  (ev_uncorrectable),
      .ev_drop_egress    (ev_drop_egress)
  );

  mgw_enc u_enc (
      .clk               (clk),
      .rst_n             (rst_n),
      .enc_stair         (enc_stair),
      .s_axis_enc_tvalid (s_axis_enc_tvalid),
      .s_axis_enc_tready (s_axis_enc_tready),
      .s_axis_enc_tdata  (s_axis_enc_tdata),
      .s_axis_enc_tuser  (s_axis_enc_tuser),
      .s_axis_enc_tlast  (s_axis_enc_tlast),
      .m_axis_enc_tvalid (m_axis_enc_tvalid),
      .m_axis_enc_tready (m_axis_enc_tready),
      .m_axis_enc_tdata  (m_axis_enc_tdata),
      .m_axis_enc_tuser  (m_axis_enc_tuser),
      .m_axis_enc_tlast  (m_axis_enc_tlast),
      .ev_enc_frame      (ev_enc_frame),
      .ev_enc_framing_err(ev_enc_framing_err)
  );

  mgw_mon u_mon (
      .clk               (clk),
      .presetn           (presetn),
      .ev_frame_in       (ev_frame_in),
      .ev_drop_sof       (ev_drop_sof),
      .ev_drop_decode    (ev_drop_decode),
      .ev_framing_err    (ev_framing_err),
      .ev_frame_out      (ev_frame_out),
      .ev_uncorrectable  (ev_uncorrectable),
      .ev_half_valid     (ev_half_valid),
      .ev_half_iter      (ev_half_iter),
      .ev_half_fails     (ev_half_fails),
      .ev_half_vetoes    (ev_half_vetoes),
      .ev_corr_valid     (ev_corr_valid),
      .ev_corr_ones      (ev_corr_ones),
      .ev_corr_zeros     (ev_corr_zeros),
      .ev_enc_frame      (ev_enc_frame),
      .ev_enc_framing_err(ev_enc_framing_err),
      .ev_chain_break    (ev_chain_break),
      .ev_drop_egress    (ev_drop_egress),
      .snapshot          (snapshot),
      .snap_counters     (snap_counters),
      .sat_event         (sat_event)
  );

  mgw_regs #(
      .HARD(HARD)
  ) u_regs (
      .clk           (clk),
      .presetn       (presetn),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .cfg_next      (cfg_next),
      .cfg_take      (cfg_take),
      .commit_in     (cfg_commit),
      .snapshot      (snapshot),
      .snap_counters (snap_counters),
      .ev_drop       (ev_drop_sof | ev_drop_decode | ev_drop_egress),
      .ev_framing    (|ev_framing_err),
      .ev_uncorr     (ev_uncorrectable),
      .ev_sat        (sat_event),
      .ev_enc_framing(|ev_enc_framing_err),
      .ev_chain_break(ev_chain_break),
      .enc_stair     (enc_stair),
      .irq           (irq)
  );

endmodule
