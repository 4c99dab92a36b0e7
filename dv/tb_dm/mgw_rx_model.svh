// Model calls of the system tests

import "DPI-C" mgw_model_decode_dpi = function void mgw_rx_model_decode(
  input  int  cfg  [24],
  input  byte in   [],
  output byte info [],
  output int  res  [24]
);

import "DPI-C" mgw_model_status = function int mgw_rx_model_status(
  input int res [24],
  input int seq
);

import "DPI-C" mgw_model_encode_dpi = function void mgw_rx_model_encode(
  input  byte info [],
  output byte code []
);

// Model table slots of the system tests
localparam int RX_SLOT_SHADOW = 0;
localparam int RX_SLOT_ACTIVE = 1;
localparam int RX_SLOT_TX = 2;
localparam int RX_SLOT_WRITE = 3;

// Table formats of the model
localparam int RX_FORMAT_8QAM = 0;
localparam int RX_FORMAT_RING = 1;
localparam int RX_FORMAT_RANDOM = 2;

localparam int RX_FRAME_BITS = 65536;
localparam int RX_INFO_BITS = 239 * 239;
localparam int RX_GROUP_SYMS = 32768;
localparam int RX_GROUP_BEATS = 256;
localparam int RX_SYMS_PER_BEAT = 128;
localparam int RX_GROUP_WORDS = 342;
localparam int RX_GROUP_OUT_BEATS = 384;

// Staircase blocks
import "DPI-C" function void mgw_sc_reset();

import "DPI-C" mgw_sc_push_dpi = function int mgw_rx_sc_push(
  input byte llr         [],
  input int  cfg         [24],
  input int  seq,
  input int  chain_start
);

import "DPI-C" mgw_sc_end_chain = function int mgw_rx_sc_end_chain();

import "DPI-C" mgw_sc_pop_dpi = function int mgw_rx_sc_pop(
  output byte info [],
  output int  res  [24]
);

import "DPI-C" mgw_enc_sc_block_packed = function void mgw_rx_enc_sc_block(
  input  bit [127:0] previous[128],
  input  bit [110:0] info    [128],
  output bit [127:0] code    [128]
);

localparam int RX_SC_BITS = 128 * 128;
localparam int RX_SC_INFO_BITS = 128 * 111;
localparam int RX_SC_BLOCKS = 12;
localparam int RX_SC_BEATS = 32;

// Framing bit of the demapper's CTRL register
localparam int RX_DM_STAIR_BIT = 4;
