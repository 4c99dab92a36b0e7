// Top-level testbench bus

interface mgw_tb_if (
    input logic clk
);
  logic         rst_n;
  logic         presetn;
  logic         cfg_commit;

  // LLR input, sized for the soft build
  logic         llr_tvalid;
  logic         llr_tready;
  logic [3071:0] llr_tdata;
  logic [0:0]   llr_tuser;
  logic         llr_tlast;

  // Information output
  logic         info_tvalid;
  logic         info_tready;
  logic [477:0] info_tdata;
  logic [33:0]  info_tuser;
  logic         info_tlast;

  // Encoder input and output
  logic         enc_in_tvalid;
  logic         enc_in_tready;
  logic [477:0] enc_in_tdata;
  logic [0:0]   enc_in_tuser;
  logic         enc_in_tlast;
  logic         enc_out_tvalid;
  logic         enc_out_tready;
  logic [511:0] enc_out_tdata;
  logic [0:0]   enc_out_tuser;
  logic         enc_out_tlast;

  // APB
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [11:0]  paddr;
  logic [31:0]  pwdata;
  logic [3:0]   pstrb;
  logic [2:0]   pprot;
  logic [31:0]  prdata;
  logic         pready;
  logic         pslverr;
  logic         irq;
endinterface
