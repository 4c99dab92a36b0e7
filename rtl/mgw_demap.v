// 4D demapper

`include "mgw_dm_defs.vh"

module mgw_demap #(
    parameter HARD        = 0,
    parameter SLICE_UNITS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire presetn,

    input  wire                      s_axis_sym_tvalid,
    output wire                      s_axis_sym_tready,
    input  wire [`MGW_DM_BEAT_W-1:0] s_axis_sym_tdata,
    input  wire [               0:0] s_axis_sym_tuser,

    output wire                          m_axis_llr_tvalid,
    input  wire                          m_axis_llr_tready,
    output wire [512*(HARD ? 1 : 6)-1:0] m_axis_llr_tdata,
    output wire [                   0:0] m_axis_llr_tuser,
    output wire                          m_axis_llr_tlast,

    input  wire                      psel,
    input  wire                      penable,
    input  wire                      pwrite,
    input  wire [              31:0] pwdata,
    input  wire [               3:0] pstrb,
    input  wire [               2:0] pprot,
    input  wire [`MGW_DM_ADDR_W-1:0] paddr,
    output wire [              31:0] prdata,
    output wire                      pready,
    output wire                      pslverr,

    output wire irq,
    output wire dec_commit
);

  localparam integer UNITS = `MGW_DM_UNITS;
  localparam integer SLICES = UNITS / SLICE_UNITS;
  localparam integer SYM_W = `MGW_DM_SYM_W;
  localparam integer BITS = `MGW_DM_BITS;
  localparam integer OUT_W = `MGW_DM_UNIT_OUT_W(HARD);
  localparam integer SAT_W = UNITS * BITS;

  wire table_ready;
  wire group_start;
  wire group_resync;
  wire group_discard;
  wire [`MGW_DM_MAGS_W-1:0] act_mag;
  wire [`MGW_DM_PICKS_W-1:0] act_pick;
  wire [`MGW_DM_PART_ES_W-1:0] act_part_energy;
  wire [`MGW_DM_SHIFT_W-1:0] act_shift;
  wire act_stair;

  wire advance;
  wire [`MGW_DM_WORD_W-1:0] word_data;
  wire word_valid;
  wire word_first;
  wire word_last;
  wire word_head_first;
  wire word_young;
  wire flow_start;
  wire flow_flush;
  wire flow_advance_next;

  wire [UNITS*OUT_W-1:0] results;
  wire [SAT_W-1:0] sats;
  wire [`MGW_DM_SAT_COUNT_W-1:0] sat_count;

  // Registers and table
  mgw_dm_regs #(
      .HARD(HARD)
  ) u_regs (
      .clk            (clk),
      .presetn        (presetn),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .group_start    (group_start),
      .group_resync   (group_resync),
      .group_discard  (group_discard),
      .sat_count      (sat_count),
      .table_ready    (table_ready),
      .act_mag        (act_mag),
      .act_pick       (act_pick),
      .act_part_energy(act_part_energy),
      .act_shift      (act_shift),
      .act_stair      (act_stair),
      .dec_commit     (dec_commit)
  );

  // Symbol input and words
  mgw_dm_in u_in (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_sym_tvalid(s_axis_sym_tvalid),
      .s_axis_sym_tready(s_axis_sym_tready),
      .s_axis_sym_tdata (s_axis_sym_tdata),
      .s_axis_sym_tuser (s_axis_sym_tuser),
      .table_ready      (table_ready),
      .group_start      (group_start),
      .group_resync     (group_resync),
      .group_discard    (group_discard),
      .advance          (advance),
      .word_data        (word_data),
      .word_valid       (word_valid),
      .word_first       (word_first),
      .word_last        (word_last),
      .word_head_first  (word_head_first),
      .word_young       (word_young),
      .flow_start       (flow_start),
      .flow_flush       (flow_flush),
      .flow_advance_next(flow_advance_next)
  );

  // Symbol units
  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      mgw_dm_slice #(
          .HARD (HARD),
          .UNITS(SLICE_UNITS)
      ) u_slice (
          .clk       (clk),
          .rst_n     (rst_n),
          .advance   (advance),
          .head_first(word_head_first),
          .syms      (word_data[slice*SLICE_UNITS*SYM_W+:SLICE_UNITS*SYM_W]),
          .act_mag   (act_mag),
          .act_pick  (act_pick),
          .act_energy(act_part_energy),
          .act_shift (act_shift),
          .results   (results[slice*SLICE_UNITS*OUT_W+:SLICE_UNITS*OUT_W]),
          .sats      (sats[slice*SLICE_UNITS*BITS+:SLICE_UNITS*BITS])
      );
    end
  endgenerate

  // LLR output
  mgw_dm_out #(
      .HARD(HARD)
  ) u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .advance          (advance),
      .word_valid       (word_valid),
      .word_first       (word_first),
      .word_last        (word_last),
      .word_young       (word_young),
      .results          (results),
      .sats             (sats),
      .flow_start       (flow_start),
      .flow_flush       (flow_flush),
      .flow_advance_next(flow_advance_next),
      .act_stair        (act_stair),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .sat_count        (sat_count)
  );

endmodule
