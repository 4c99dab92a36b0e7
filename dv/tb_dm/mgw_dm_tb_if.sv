// Demapper testbench bus

interface mgw_dm_tb_if (
    input logic clk
);
  logic          rst_n;
  logic          presetn;

  // Symbol input
  logic          sym_tvalid;
  logic          sym_tready;
  logic [4095:0] sym_tdata;
  logic [0:0]    sym_tuser;

  // Demapper LLR output, sized for the soft build
  logic          llr_tvalid;
  logic          llr_tready;
  logic [3071:0] llr_tdata;
  logic [0:0]    llr_tuser;
  logic          llr_tlast;
  logic          dec_commit;

  // Decoder output of the system top
  logic          info_tvalid;
  logic          info_tready;
  logic [477:0]  info_tdata;
  logic [33:0]   info_tuser;
  logic          info_tlast;

  // Encoder ports of the system top
  logic          enc_in_tvalid;
  logic          enc_in_tready;
  logic [477:0]  enc_in_tdata;
  logic [0:0]    enc_in_tuser;
  logic          enc_in_tlast;
  logic          enc_out_tvalid;
  logic          enc_out_tready;
  logic [511:0]  enc_out_tdata;
  logic [0:0]    enc_out_tuser;
  logic          enc_out_tlast;

  // APB, with the system top's 13 address bits
  logic          psel;
  logic          penable;
  logic          pwrite;
  logic [12:0]   paddr;
  logic [31:0]   pwdata;
  logic [3:0]    pstrb;
  logic [2:0]    pprot;
  logic [31:0]   prdata;
  logic          pready;
  logic          pslverr;
  logic          irq;
endinterface
