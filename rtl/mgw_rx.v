// Mangawhai-FEC receive top

`include "mgw_defs.vh"
`include "mgw_dm_defs.vh"

module mgw_rx #(
    parameter HARD = 0
) (
    input wire clk,
    input wire rst_n,
    input wire presetn,

    input  wire                      s_axis_sym_tvalid,
    output wire                      s_axis_sym_tready,
    input  wire [`MGW_DM_BEAT_W-1:0] s_axis_sym_tdata,
    input  wire [               0:0] s_axis_sym_tuser,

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
    input  wire [12:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    output wire irq
);

  localparam LLR_W = `MGW_LLR_PER_BEAT * `MGW_IN_W(HARD);

  // Demapper to decoder
  wire             llr_tvalid;
  wire             llr_tready;
  wire [LLR_W-1:0] llr_tdata;
  wire [      0:0] llr_tuser;
  wire             llr_tlast;
  wire             dec_commit;

  // APB windows
  wire             dm_window;
  wire [     31:0] dec_prdata;
  wire             dec_pready;
  wire             dec_pslverr;
  wire             dec_irq;
  wire [     31:0] dm_prdata;
  wire             dm_pready;
  wire             dm_pslverr;
  wire             dm_irq;

  // Split the address space by its top bit
  assign dm_window = paddr[12];

  assign prdata = dm_window ? dm_prdata : dec_prdata;
  assign pready = dm_window ? dm_pready : dec_pready;
  assign pslverr = dm_window ? dm_pslverr : dec_pslverr;
  assign irq = dec_irq | dm_irq;

  mgw_demap #(
      .HARD(HARD)
  ) u_demap (
      .clk              (clk),
      .rst_n            (rst_n),
      .presetn          (presetn),
      .s_axis_sym_tvalid(s_axis_sym_tvalid),
      .s_axis_sym_tready(s_axis_sym_tready),
      .s_axis_sym_tdata (s_axis_sym_tdata),
      .s_axis_sym_tuser (s_axis_sym_tuser),
      .m_axis_llr_tvalid(llr_tvalid),
      .m_axis_llr_tready(llr_tready),
      .m_axis_llr_tdata (llr_tdata),
      .m_axis_llr_tuser (llr_tuser),
      .m_axis_llr_tlast (llr_tlast),
      .psel             (psel && dm_window),
      .penable          (penable),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .paddr            (paddr[`MGW_DM_ADDR_W-1:0]),
      .prdata           (dm_prdata),
      .pready           (dm_pready),
      .pslverr          (dm_pslverr),
      .irq              (dm_irq),
      .dec_commit       (dec_commit)
  );

  mgw_top #(
      .HARD(HARD)
  ) u_top (
      .clk               (clk),
      .rst_n             (rst_n),
      .presetn           (presetn),
      .cfg_commit        (dec_commit),
      .s_axis_llr_tvalid (llr_tvalid),
      .s_axis_llr_tready (llr_tready),
      .s_axis_llr_tdata  (llr_tdata),
      .s_axis_llr_tuser  (llr_tuser),
      .s_axis_llr_tlast  (llr_tlast),
      .m_axis_info_tvalid(m_axis_info_tvalid),
      .m_axis_info_tready(m_axis_info_tready),
      .m_axis_info_tdata (m_axis_info_tdata),
      .m_axis_info_tuser (m_axis_info_tuser),
      .m_axis_info_tlast (m_axis_info_tlast),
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
      .psel              (psel && !dm_window),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr[11:0]),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (dec_prdata),
      .pready            (dec_pready),
      .pslverr           (dec_pslverr),
      .irq               (dec_irq)
  );

endmodule
